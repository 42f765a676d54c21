rtl/dml/mrs_dml_pkg.sv
rtl/dml/mrs_dml_frame_field.sv
rtl/dml/mrs_dml_mul.sv
rtl/dml/mrs_dml_wadd.sv
rtl/dml/mrs_dml_power.sv
rtl/dml/mrs_dml_cordic.sv
rtl/dml/mrs_dml_tree.sv
rtl/dml/mrs_dml_dirtab.sv
rtl/dml/mrs_dml1_load.sv
rtl/dml/mrs_dml_peak.sv
rtl/dml/mrs_dml_refine.sv
rtl/dml/mrs_dml1.sv
rtl/dml/mrs_dml_pairtab.sv
rtl/dml/mrs_dml_prodbuf.sv
rtl/dml/mrs_dml2_sched.sv
rtl/dml/mrs_dml_lane.sv
rtl/dml/mrs_dml2_decide.sv
rtl/dml/mrs_dml2.sv
