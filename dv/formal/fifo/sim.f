rtl/common/mrs_fifo.sv
dv/formal/fifo/fifo_formal.sv
dv/formal/fifo/fifo_sva.sv
dv/formal/fifo/tb_fifo_formal.sv
