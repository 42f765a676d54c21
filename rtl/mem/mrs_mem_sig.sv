// Cube write signatures

module mrs_mem_sig
  import mrs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Range-cube beats in request order, with their slots
  input logic                  rc_beat,
  input logic                  rc_slot,
  input logic [AXI_DATA_W-1:0] rc_data,

  // Doppler-cube beats in request order, with their slots
  input logic                  dc_beat,
  input logic                  dc_slot,
  input logic [AXI_DATA_W-1:0] dc_data,

  mrs_sig_if.mem sig
);

  logic [    1:0] rc_clear;
  logic [    1:0] dc_clear;
  logic [SIG_W-1:0] rc_sig [2];
  logic [SIG_W-1:0] dc_sig [2];

  // Decode the clears per slot
  assign rc_clear = {sig.rc_clear && sig.rc_clear_slot, sig.rc_clear && !sig.rc_clear_slot};
  assign dc_clear = {sig.dc_clear && sig.dc_clear_slot, sig.dc_clear && !sig.dc_clear_slot};

  // One signature register per slot behind each shared reduction
  mrs_crc32 #(
      .DATA_W  (AXI_DATA_W),
      .CHANNELS(2)
  ) u_rc_crc (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (rc_clear),
    .enable (rc_beat),
    .channel(rc_slot),
    .data   (rc_data),
    .crc    (rc_sig)
  );

  mrs_crc32 #(
      .DATA_W  (AXI_DATA_W),
      .CHANNELS(2)
  ) u_dc_crc (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (dc_clear),
    .enable (dc_beat),
    .channel(dc_slot),
    .data   (dc_data),
    .crc    (dc_sig)
  );

  assign sig.rc_sig = rc_sig;
  assign sig.dc_sig = dc_sig;

endmodule
