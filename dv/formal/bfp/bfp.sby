[tasks]
prove

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --top bfp_formal mrs_pkg.sv mrs_bfp_enc_bound.sv mrs_bfp_enc_pick.sv mrs_bfp_enc_prep.sv mrs_bfp_enc_mul.sv mrs_bfp_enc_round.sv mrs_bfp_dec_mul.sv mrs_bfp_dec_round.sv bfp_formal.sv
prep -top bfp_formal

[files]
rtl/pkg/mrs_pkg.sv
rtl/common/mrs_bfp_enc_bound.sv
rtl/common/mrs_bfp_enc_pick.sv
rtl/common/mrs_bfp_enc_prep.sv
rtl/common/mrs_bfp_enc_mul.sv
rtl/common/mrs_bfp_enc_round.sv
rtl/common/mrs_bfp_dec_mul.sv
rtl/common/mrs_bfp_dec_round.sv
dv/formal/bfp/bfp_formal.sv
