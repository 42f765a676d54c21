// Frame admission and acquisition done

interface mrs_acq_if;
  import mrs_pkg::*;

  logic               req;
  logic               grant;
  logic [FRAME_W-1:0] frame;
  logic               slot;
  logic               done;
  logic               done_slot;
  logic               done_aborted;

  modport seq(
      input req,
      output grant,
      output frame,
      output slot,
      input done,
      input done_slot,
      input done_aborted
  );
  modport ingest(output req, input grant, input frame, input slot);
  modport rfft(output done, output done_slot, output done_aborted);

endinterface
