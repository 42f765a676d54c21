[tasks]
depth1
depth3
depth4
depth16

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
depth1: read_slang -G DEPTH=1 --top fifo_formal mrs_fifo.sv fifo_formal.sv
depth3: read_slang -G DEPTH=3 --top fifo_formal mrs_fifo.sv fifo_formal.sv
depth4: read_slang -G DEPTH=4 --top fifo_formal mrs_fifo.sv fifo_formal.sv
depth16: read_slang -G DEPTH=16 --top fifo_formal mrs_fifo.sv fifo_formal.sv
prep -top fifo_formal

[files]
rtl/common/mrs_fifo.sv
dv/formal/fifo/fifo_formal.sv
