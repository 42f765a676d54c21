// Doppler-division MIMO cover points

module mrs_ddm_cover
  import mrs_pkg::*;
#(
  parameter int signed EXP_LOW  = -16,
  parameter int signed EXP_HIGH = 5
) (
  input logic            clk,
  input logic            rst_n,

  // Frame admission and slot contexts
  input logic            admit,
  input logic            admit_slot,
  input logic [1:0]      ctx_ddm,
  input logic [3:0]      ctx_sub_bands [2],
  input logic [3:0]      ctx_n_ddm     [2],
  input logic [1:0]      slot_busy,

  // Angle stage and the detections leaving snapshot fetch
  input logic            angle_start,
  input logic            angle_slot,
  input logic            meta_valid,
  input logic            meta_ready,
  input mrs_meta_t       meta_data
);

  logic admit_q;
  logic admit_slot_q;
  logic angle_slot_q;
  logic admitted_ddm_q;
  logic detection;
  logic ddm_detection;
  logic [4:0] rotation_end;

  // Read the context of an admitted frame in the cycle after the admission
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_q      <= 1'b0;
      admit_slot_q <= 1'b0;
      angle_slot_q <= 1'b0;
    end else begin
      admit_q      <= admit;
      admit_slot_q <= admit_slot;
      if (angle_start) angle_slot_q <= angle_slot;
    end
  end

  assign admitted_ddm_q = admit_q && ctx_ddm[admit_slot_q];

  // Take each detection of a DDM frame whose snapshot was read
  assign detection     = meta_valid && meta_ready && !meta_data.is_end;
  assign ddm_detection = detection && ctx_ddm[angle_slot_q] && !meta_data.read_error;

  // One past the sub-band of the last transmitter, before the wrap
  assign rotation_end = 5'(meta_data.ddm.rotation) + 5'(ctx_n_ddm[angle_slot_q]);

  // Mode of each admitted frame
  admitted_tdm: cover property (@(posedge clk) disable iff (!rst_n)
    admit_q && !ctx_ddm[admit_slot_q]);

  admitted_ddm: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_ddm_q);

  // Every sub-band count of a DDM frame
  ddm_sub_bands_2: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_ddm_q && (ctx_sub_bands[admit_slot_q] == 4'd2));

  ddm_sub_bands_3: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_ddm_q && (ctx_sub_bands[admit_slot_q] == 4'd3));

  ddm_sub_bands_4: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_ddm_q && (ctx_sub_bands[admit_slot_q] == 4'd4));

  ddm_sub_bands_5: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_ddm_q && (ctx_sub_bands[admit_slot_q] == 4'd5));

  ddm_sub_bands_6: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_ddm_q && (ctx_sub_bands[admit_slot_q] == 4'd6));

  ddm_sub_bands_7: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_ddm_q && (ctx_sub_bands[admit_slot_q] == 4'd7));

  ddm_sub_bands_8: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_ddm_q && (ctx_sub_bands[admit_slot_q] == 4'd8));

  ddm_sub_bands_9: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_ddm_q && (ctx_sub_bands[admit_slot_q] == 4'd9));

  ddm_sub_bands_10: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_ddm_q && (ctx_sub_bands[admit_slot_q] == 4'd10));

  ddm_sub_bands_11: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_ddm_q && (ctx_sub_bands[admit_slot_q] == 4'd11));

  ddm_sub_bands_12: cover property (@(posedge clk) disable iff (!rst_n)
    admitted_ddm_q && (ctx_sub_bands[admit_slot_q] == 4'd12));

  // A used transmitter whose sub-band wraps past M - 1
  ddm_rotation_wraps: cover property (@(posedge clk) disable iff (!rst_n)
    ddm_detection && (rotation_end > 5'(ctx_sub_bands[angle_slot_q])));

  ddm_weak_rotation: cover property (@(posedge clk) disable iff (!rst_n)
    ddm_detection && meta_data.ddm.weak_rotation);

  // Exponent of a snapshot of zeros, and the largest that any snapshot reaches.
  // An exponent of 6 needs a sum part of 2^19 cube LSB, and no 16-bit snapshot
  // gives more than 489,168 at any M and sub-band.
  ddm_exponent_low: cover property (@(posedge clk) disable iff (!rst_n)
    ddm_detection && (meta_data.ddm.exp == DDM_EXP_W'(EXP_LOW)));

  ddm_exponent_high: cover property (@(posedge clk) disable iff (!rst_n)
    ddm_detection && (meta_data.ddm.exp == DDM_EXP_W'(EXP_HIGH)));

  // Two frames in flight in different modes
  mode_change_in_flight: cover property (@(posedge clk) disable iff (!rst_n)
    (slot_busy == 2'b11) && (ctx_ddm[0] != ctx_ddm[1]));

endmodule
