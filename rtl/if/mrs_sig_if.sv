// Cube write signatures of the two slots

interface mrs_sig_if;
  import mrs_pkg::*;

  // Clear a slot's range-cube signature at the frame's admission and its
  // Doppler-cube signature at the frame's Doppler start
  logic             rc_clear;
  logic             rc_clear_slot;
  logic             dc_clear;
  logic             dc_clear_slot;

  // CRC-32 of each slot's writes so far, final XOR applied
  logic [SIG_W-1:0] rc_sig [2];
  logic [SIG_W-1:0] dc_sig [2];

  modport ctrl(output rc_clear, output rc_clear_slot, output dc_clear, output dc_clear_slot);
  modport mem(
      input rc_clear,
      input rc_clear_slot,
      input dc_clear,
      input dc_clear_slot,
      output rc_sig,
      output dc_sig
  );
  modport pcw(input rc_sig, input dc_sig);

endinterface
