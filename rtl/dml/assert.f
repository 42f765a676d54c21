rtl/dml/mrs_dml1_chk.sv
rtl/dml/mrs_dml2_chk.sv
rtl/dml/mrs_dml_bind.sv
