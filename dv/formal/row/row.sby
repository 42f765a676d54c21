[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top row_formal mrs_pkg.sv mrs_snap_ddm_row.sv row_formal.sv
# Give a read past the end of an array a free value, as synthesis may
proc
setundef -anyseq
prep -top row_formal

[files]
rtl/pkg/mrs_pkg.sv
rtl/snap/mrs_snap_ddm_row.sv
dv/formal/row/row_formal.sv
