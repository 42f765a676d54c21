// Velocity disambiguation cover points

module mrs_vel_cover
  import mrs_pkg::*;
(
  input logic         clk,
  input logic         rst_n,

  // Detection stage and slot contexts
  input logic         detect_start,
  input logic         detect_slot,
  input logic         detect_aborted,
  input logic [1:0]   ctx_vel,
  input logic [1:0]   ctx_ddm,

  // Link between CFAR and the unit, and one hypothesis of the unit
  input logic         no_map,
  input logic         res_valid,
  input mrs_vel_res_t res,
  input logic         row_outside,

  // Detections taken by snapshot fetch in the angle stage
  input logic         angle_start,
  input logic         angle_slot,
  input logic         det_valid,
  input logic         det_ready,
  input mrs_det_msg_t det_data
);

  typedef enum logic [2:0] {
    KIND_RESET,
    KIND_ON,
    KIND_ABORTED,
    KIND_OFF,
    KIND_DDM
  } kind_e;

  kind_e kind;
  kind_e prev_kind_q;
  kind_e start_prev_q;
  logic  start_on_q;
  logic  angle_slot_q;
  logic  result;
  logic  rotated;

  // Kind of the frame at each detection stage start
  always_comb begin
    if (detect_aborted) begin
      kind = KIND_ABORTED;
    end else if (ctx_vel[detect_slot]) begin
      kind = KIND_ON;
    end else if (ctx_ddm[detect_slot]) begin
      kind = KIND_DDM;
    end else begin
      kind = KIND_OFF;
    end
  end

  // Remember the frame before, and read no_map in the cycle after the start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_kind_q  <= KIND_RESET;
      start_prev_q <= KIND_RESET;
      start_on_q   <= 1'b0;
      angle_slot_q <= 1'b0;
    end else begin
      start_on_q <= detect_start && (kind == KIND_ON);
      if (detect_start) begin
        prev_kind_q  <= kind;
        start_prev_q <= prev_kind_q;
      end
      if (angle_start) begin
        angle_slot_q <= angle_slot;
      end
    end
  end

  // Results with a usable map, and detections that snapshot fetch rotates
  assign result  = res_valid && !no_map;
  assign rotated = det_valid && det_ready && !det_data.is_end && det_data.vel.resolved
                && (det_data.vel.k != '0) && ctx_vel[angle_slot_q] && !ctx_ddm[angle_slot_q];

  // Setting of each detection stage
  vel_stage_on: cover property (@(posedge clk) disable iff (!rst_n)
    detect_start && !detect_aborted && ctx_vel[detect_slot]);

  vel_stage_off: cover property (@(posedge clk) disable iff (!rst_n)
    detect_start && !detect_aborted && !ctx_vel[detect_slot]);

  // Kept map usable, and each reason why not
  vel_map_usable: cover property (@(posedge clk) disable iff (!rst_n)
    start_on_q && !no_map);

  vel_no_map_reset: cover property (@(posedge clk) disable iff (!rst_n)
    start_on_q && no_map && (start_prev_q == KIND_RESET));

  vel_no_map_aborted: cover property (@(posedge clk) disable iff (!rst_n)
    start_on_q && no_map && (start_prev_q == KIND_ABORTED));

  vel_no_map_off: cover property (@(posedge clk) disable iff (!rst_n)
    start_on_q && no_map && (start_prev_q == KIND_OFF));

  vel_no_map_ddm: cover property (@(posedge clk) disable iff (!rst_n)
    start_on_q && no_map && (start_prev_q == KIND_DDM));

  // Outcomes of a detection tested against the map
  vel_resolved: cover property (@(posedge clk) disable iff (!rst_n)
    result && res.resolved);

  vel_weak: cover property (@(posedge clk) disable iff (!rst_n)
    result && res.weak_rival);

  vel_no_candidate: cover property (@(posedge clk) disable iff (!rst_n)
    result && !res.resolved && !res.weak_rival);

  vel_k_min: cover property (@(posedge clk) disable iff (!rst_n)
    result && res.resolved && (res.k == -VEL_KS_W'(15)));

  vel_k_max: cover property (@(posedge clk) disable iff (!rst_n)
    result && res.resolved && (res.k == VEL_KS_W'(15)));

  // A hypothesis whose previous range bin is outside the kept frame
  vel_row_outside: cover property (@(posedge clk) disable iff (!rst_n)
    row_outside);

  // A snapshot rotated by its wrap count
  vel_rotated: cover property (@(posedge clk) disable iff (!rst_n)
    rotated);

endmodule
