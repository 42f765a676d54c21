rtl/pkg/mrs_pkg.sv
rtl/common/mrs_bfp_enc_bound.sv
rtl/common/mrs_bfp_enc_pick.sv
rtl/common/mrs_bfp_enc_prep.sv
rtl/common/mrs_bfp_enc_mul.sv
rtl/common/mrs_bfp_enc_round.sv
rtl/common/mrs_bfp_dec_mul.sv
rtl/common/mrs_bfp_dec_round.sv
dv/formal/bfp/bfp_formal.sv
dv/formal/bfp/bfp_sva.sv
dv/formal/bfp/tb_bfp_formal.sv
