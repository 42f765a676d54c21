// Memory read client: logical request, then data beats that are never stalled

interface mrs_rd_if;
  import mrs_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  mrs_mreq_t             req;
  logic                  data_valid;
  logic [AXI_DATA_W-1:0] data;
  logic                  data_error;
  logic                  data_last;
  logic [3:0]            data_tag;

  modport client(
      output req_valid,
      input req_ready,
      output req,
      input data_valid,
      input data,
      input data_error,
      input data_last,
      input data_tag
  );
  modport engine(
      input req_valid,
      output req_ready,
      input req,
      output data_valid,
      output data,
      output data_error,
      output data_last,
      output data_tag
  );

endinterface
