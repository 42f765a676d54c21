// Frame admission and acquisition done

interface mrs_acq_if;
  import mrs_pkg::*;

  logic               req;
  logic               req_generated;
  logic               gen_pending;
  logic               grant;
  logic [FRAME_W-1:0] frame;
  logic               slot;
  logic               done;
  logic               done_slot;
  logic               done_aborted;

  modport seq(
      input req,
      input req_generated,
      output gen_pending,
      output grant,
      output frame,
      output slot,
      input done,
      input done_slot,
      input done_aborted
  );
  modport ingest(
      output req,
      output req_generated,
      input gen_pending,
      input grant,
      input frame,
      input slot
  );
  modport rfft(output done, output done_slot, output done_aborted);

endinterface
