// Stage start and done between the sequencer and a stage

interface mrs_stage_if;
  import mrs_pkg::*;

  logic               start;
  logic [FRAME_W-1:0] frame;
  logic               slot;
  logic               aborted;
  logic               done;

  modport seq(output start, output frame, output slot, output aborted, input done);
  modport unit(input start, input frame, input slot, input aborted, output done);
  modport monitor(input start, input frame, input slot, input aborted, input done);

endinterface
