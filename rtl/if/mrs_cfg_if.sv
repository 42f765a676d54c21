// Frame contexts, per-frame status and live settings from the register block

interface mrs_cfg_if;
  import mrs_pkg::*;

  mrs_cfg_t                    ctx       [2];
  mrs_fstat_t                  fstat     [2];
  logic                        configured;
  mrs_owner_e                  rc_owner  [2];
  mrs_owner_e                  dc_owner  [2];
  logic [AXI_ADDR_W-1:$clog2(RING_ENTRY_BYTES)] ring_base;
  logic [4:0]                  ring_size_log;
  logic [31:0]                 ring_tail;
  logic [15:0]                 coal_count;
  logic [23:0]                 coal_timeout;

  modport ctrl(
      output ctx,
      output fstat,
      output configured,
      output rc_owner,
      output dc_owner,
      output ring_base,
      output ring_size_log,
      output ring_tail,
      output coal_count,
      output coal_timeout
  );
  modport unit(
      input ctx,
      input fstat,
      input configured,
      input rc_owner,
      input dc_owner,
      input ring_base,
      input ring_size_log,
      input ring_tail,
      input coal_count,
      input coal_timeout
  );

endinterface
