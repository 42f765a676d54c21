// Error and counter events from the units to the register block

interface mrs_evt_if;
  import mrs_pkg::*;

  // Ingest
  logic            line_abort;
  logic            line_abort_slot;
  logic            stall;
  logic            discard;
  logic [N_RX-1:0] clip;
  logic            interference;
  logic            line_done;

  // Range FFT
  logic            range_overflow;
  logic            range_overflow_slot;
  logic            rc_write_error;
  logic            rc_write_error_slot;

  // Memory engine
  logic            owner_refused;

  // Doppler
  logic            doppler_overflow;
  logic            doppler_overflow_slot;
  logic            tile_read_error;
  logic            tile_read_error_slot;
  logic            dc_write_error;
  logic            dc_write_error_slot;
  logic            tile_format_error;
  logic            tile_format_error_slot;

  // CFAR
  logic            list_overflow;

  // Snapshot fetch
  logic            snap_read_error;
  logic            snap_format_error;

  // Point-cloud writer
  logic            ring_write_error;
  logic            ring_full;
  logic            records_irq;
  logic            frame_done;
  logic [31:0]     ring_head;

  // Self-test result of a frame with the tone on, with its summary's response
  logic                         stt_valid;
  mrs_stt_status_t              stt_status;
  logic [SIG_NUM-1:0][SIG_W-1:0] stt_sig;

  modport ingest(
      output line_abort,
      output line_abort_slot,
      output stall,
      output discard,
      output clip,
      output interference,
      output line_done
  );
  modport rfft(
      output range_overflow,
      output range_overflow_slot,
      output rc_write_error,
      output rc_write_error_slot
  );
  modport mem(output owner_refused);
  modport doppler(
      output doppler_overflow,
      output doppler_overflow_slot,
      output tile_read_error,
      output tile_read_error_slot,
      output dc_write_error,
      output dc_write_error_slot,
      output tile_format_error,
      output tile_format_error_slot
  );
  modport cfar(output list_overflow);
  modport snap(
      output snap_read_error,
      output snap_format_error
  );
  modport pcw(
      output ring_write_error,
      output ring_full,
      output records_irq,
      output frame_done,
      output ring_head,
      output stt_valid,
      output stt_status,
      output stt_sig
  );
  modport ctrl(
      input line_abort,
      input line_abort_slot,
      input stall,
      input discard,
      input clip,
      input interference,
      input line_done,
      input range_overflow,
      input range_overflow_slot,
      input rc_write_error,
      input rc_write_error_slot,
      input owner_refused,
      input doppler_overflow,
      input doppler_overflow_slot,
      input tile_read_error,
      input tile_read_error_slot,
      input dc_write_error,
      input dc_write_error_slot,
      input tile_format_error,
      input tile_format_error_slot,
      input list_overflow,
      input snap_read_error,
      input snap_format_error,
      input ring_write_error,
      input ring_full,
      input records_irq,
      input frame_done,
      input ring_head,
      input stt_valid,
      input stt_status,
      input stt_sig
  );

endinterface
