// Product buffer link between the two DML units

interface mrs_prod_if;
  import mrs_pkg::*;

  // Free slot offered by DML2, taken by DML1 at the start of a sweep
  logic                           alloc_valid;
  logic                           alloc_ready;
  logic          [DML_SLOT_W-1:0] alloc_slot;

  // One product per cycle into the slot that DML1 holds
  logic                           wr_valid;
  logic          [DML_SLOT_W-1:0] wr_slot;
  logic          [   STEER_W-1:0] wr_index;
  mrs_dml_prod_t                  wr_data;

  // Two-target request; the slot passes to DML2, which frees it after the result
  logic                           req_valid;
  logic                           req_ready;
  mrs_dml_req_t                   req;

  // Slot given back by DML1 when no request is made
  logic                           rel_valid;
  logic          [DML_SLOT_W-1:0] rel_slot;

  modport dml1(
      input alloc_valid,
      output alloc_ready,
      input alloc_slot,
      output wr_valid,
      output wr_slot,
      output wr_index,
      output wr_data,
      output req_valid,
      input req_ready,
      output req,
      output rel_valid,
      output rel_slot
  );
  modport dml2(
      output alloc_valid,
      input alloc_ready,
      output alloc_slot,
      input wr_valid,
      input wr_slot,
      input wr_index,
      input wr_data,
      input req_valid,
      output req_ready,
      input req,
      input rel_valid,
      input rel_slot
  );
  modport monitor(
      input alloc_valid,
      input alloc_ready,
      input alloc_slot,
      input wr_valid,
      input wr_slot,
      input wr_index,
      input wr_data,
      input req_valid,
      input req_ready,
      input req,
      input rel_valid,
      input rel_slot
  );

endinterface
