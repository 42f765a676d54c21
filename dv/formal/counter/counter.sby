[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 24

[engines]
smtbmc yices

[script]
prove: read_slang --top counter_formal mrs_ctrl_counter.sv counter_formal.sv
bmc: read_slang -G WIDTH=8 -G LOW_W=4 --top counter_formal mrs_ctrl_counter.sv counter_formal.sv
prep -top counter_formal

[files]
rtl/ctrl/mrs_ctrl_counter.sv
dv/formal/counter/counter_formal.sv
