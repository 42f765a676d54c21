rtl/pkg/mrs_pkg.sv
rtl/snap/mrs_snap_ddm_row.sv
dv/formal/row/row_formal.sv
dv/formal/row/row_sva.sv
dv/formal/row/tb_row_formal.sv
