// Link between CFAR and velocity disambiguation

interface mrs_vel_if;
  import mrs_pkg::*;

  // Disambiguation requests in list order
  logic          req_valid;
  logic          req_ready;
  mrs_vel_req_t  req;

  // One result per request, in request order, taken in the cycle it is valid
  logic          res_valid;
  mrs_vel_res_t  res;

  // Dilation pass cells, one per cycle while valid, always taken
  logic          cell_valid;
  mrs_vel_cell_t cell_data;

  // Kept map written and tagged; no_map holds from the stage start to the next
  logic          dilate_done;
  logic          no_map;

  modport cfar(
      output req_valid,
      output req,
      input req_ready,
      input res_valid,
      input res,
      output cell_valid,
      output cell_data,
      input dilate_done,
      input no_map
  );
  modport vel(
      input req_valid,
      input req,
      output req_ready,
      output res_valid,
      output res,
      input cell_valid,
      input cell_data,
      output dilate_done,
      output no_map
  );
  modport monitor(
      input req_valid,
      input req,
      input req_ready,
      input res_valid,
      input res,
      input cell_valid,
      input cell_data,
      input dilate_done,
      input no_map
  );

endinterface
