dv/coverage/mrs_top_cover.sv
dv/coverage/mrs_ddm_cover.sv
dv/coverage/mrs_dmle_cover.sv
dv/coverage/mrs_dmle_pairs_cover.sv
dv/coverage/mrs_vel_cover.sv
dv/coverage/mrs_ingest_cover.sv
dv/coverage/mrs_cfar_cover.sv
dv/coverage/mrs_dml_cover.sv
dv/coverage/mrs_pcw_cover.sv
dv/coverage/mrs_ctrl_cover.sv
dv/coverage/mrs_tone_cover.sv
dv/coverage/mrs_tone_sum_cover.sv
dv/coverage/mrs_cover_bind.sv
