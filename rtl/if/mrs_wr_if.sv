// Memory write client: logical request, burst data, response

interface mrs_wr_if;
  import mrs_pkg::*;

  logic                  req_valid;
  logic                  req_ready;
  mrs_mreq_t             req;
  logic                  data_valid;
  logic                  data_ready;
  logic [AXI_DATA_W-1:0] data;
  logic                  data_last;
  logic                  rsp_valid;
  logic                  rsp_error;
  logic [3:0]            rsp_tag;

  modport client(
      output req_valid,
      input req_ready,
      output req,
      output data_valid,
      input data_ready,
      output data,
      output data_last,
      input rsp_valid,
      input rsp_error,
      input rsp_tag
  );
  modport engine(
      input req_valid,
      output req_ready,
      input req,
      input data_valid,
      output data_ready,
      input data,
      input data_last,
      output rsp_valid,
      output rsp_error,
      output rsp_tag
  );

endinterface
