// Table write port from the register block

interface mrs_tbl_if;
  import mrs_pkg::*;

  logic                   wr;
  logic [TBL_ID_W-1:0]    id;
  logic                   set;
  logic [TBL_INDEX_W-1:0] index;
  logic [31:0]            data;

  modport ctrl(output wr, output id, output set, output index, output data);
  modport unit(input wr, input id, input set, input index, input data);

endinterface
