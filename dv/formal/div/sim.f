rtl/common/mrs_div.sv
dv/formal/div/div_formal.sv
dv/formal/div/div_sva.sv
dv/formal/div/tb_div_formal.sv
