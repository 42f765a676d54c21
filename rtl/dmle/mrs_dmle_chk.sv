// Elevation DML checker

module mrs_dmle_chk
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
  import mrs_dmle_pkg::*;
#(
  parameter int unsigned RES_DEPTH = 4,
  parameter int unsigned CREDIT_W  = 3
) (
  input logic                           clk,
  input logic                           rst_n,
  input logic                           elem_valid,
  input logic                           elem_ready,
  input mrs_elem_t                      elem_data,
  input logic                           frame_dmle,
  input logic                           row_ready,
  input logic                           take,
  input logic                           skip,
  input logic                           take_half,
  input logic          [ EL_HALVES-1:0] busy,
  input logic          [  CREDIT_W-1:0] outstanding,
  input logic                           order_in_ready,
  input logic                           load_x,
  input logic          [    BEXP_W-1:0] bexp,
  input logic                           sweep_on,
  input logic          [EL_STEER_W-1:0] sweep_index,
  input logic                           ctx_in_ready,
  input logic                           ctx_valid,
  input logic                           done,
  input logic                           one_in_ready,
  input logic                           pair_in_ready,
  input logic                           computed_in_ready,
  input logic                           decided,
  input logic                           hand_push,
  input logic                           hand_in_ready,
  input logic                           peak_valid,
  input logic                           wr_valid,
  input logic                           wr_half,
  input logic          [EL_STEER_W-1:0] wr_index,
  input mrs_dml_prod_t                  wr_data,
  input logic                           det_valid,
  input logic                           det_ready,
  input logic                           det_half,
  input logic                           best_valid,
  input logic                           free_valid,
  input logic                           free_half,
  input logic                           res_valid,
  input logic                           res_ready,
  input mrs_dmle_res_t                  res_data,
  input logic                           tbl_wr,
  input logic          [  TBL_ID_W-1:0] tbl_id
);

  // Largest product magnitude that the arithmetic allows
  localparam int R_BOUND = 76313;

  // Detections and results that may be in the unit at once
  localparam int unsigned KINDS = 64;
  localparam int unsigned KIND_W = $clog2(KINDS);

  logic was_live;

  always_ff @(posedge clk) begin
    was_live <= rst_n;
  end

  // Check the handshake between the sweep and the pair engine
  mrs_hs_chk #(
    .W(1)
  ) u_det_hs_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(det_valid),
    .ready(det_ready),
    .data (det_half)
  );

  // Note every detection's kind as its last element enters
  logic             elem_accept;
  logic             open_q;
  logic             error_q;
  logic             kind_in;
  logic [KINDS-1:0] kinds;
  logic [     31:0] det_in;
  logic [     31:0] res_out;
  logic             res_pop;
  logic             head_kind;

  assign elem_accept = elem_valid && elem_ready;
  assign kind_in     = frame_dmle && !(error_q || elem_data.read_error);
  assign res_pop     = res_valid && res_ready;
  assign head_kind   = kinds[res_out[KIND_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q  <= 1'b0;
      error_q <= 1'b0;
      det_in  <= '0;
      res_out <= '0;
    end else begin
      if (elem_accept) begin
        open_q  <= !elem_data.last;
        error_q <= !elem_data.last && (error_q || elem_data.read_error);
      end
      if (elem_accept && elem_data.last) begin
        det_in <= det_in + 32'd1;
      end
      if (res_pop) begin
        res_out <= res_out + 32'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (elem_accept && elem_data.last) begin
      kinds[det_in[KIND_W-1:0]] <= kind_in;
    end
  end

  // One result per detection, in order, and zero for a skipped one
  a_result_has_detection :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> det_in > res_out);
  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) det_in - res_out <= KINDS);
  a_skipped_zero :
  assert property (@(posedge clk) disable iff (!rst_n) res_pop && !head_kind |-> res_data == '0);
  a_computed_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_pop && head_kind |-> res_data.count inside {2'd1, 2'd2});
  a_two_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_pop && res_data.count == 2'd2 |->
      res_data.index < res_data.index2 && res_data.frac == '0 && !res_data.edge_hit);
  a_one_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_pop && res_data.count == 2'd1 |-> res_data.index2 == '0);
  a_edge_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_pop && res_data.edge_hit |->
      res_data.index inside {EL_STEER_W'(0), EL_STEER_W'(N_EL_STEER - 1)} && res_data.frac == '0);

  // A detection leaves the intake once, with room for its result
  a_take_or_skip :
  assert property (@(posedge clk) disable iff (!rst_n) !(take && skip));
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) take || skip |-> row_ready);
  a_take_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> ctx_in_ready && order_in_ready && outstanding < CREDIT_W'(RES_DEPTH));
  a_skip_room :
  assert property (@(posedge clk) disable iff (!rst_n) skip |-> order_in_ready);
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= CREDIT_W'(RES_DEPTH));

  // Queues inside the unit never refuse
  a_done_room :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> one_in_ready && ctx_valid);
  a_best_room :
  assert property (@(posedge clk) disable iff (!rst_n) best_valid |-> pair_in_ready);
  a_decided_room :
  assert property (@(posedge clk) disable iff (!rst_n) decided |-> computed_in_ready);
  a_hand_room :
  assert property (@(posedge clk) disable iff (!rst_n) hand_push |-> hand_in_ready);

  // The sweep registers load a cycle after the start, from a detection still held
  a_row_held :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !elem_accept);
  a_load_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> load_x);
  a_bexp_held :
  assert property (@(posedge clk) disable iff (!rst_n) load_x |-> $stable(bexp));

  // A sweep is 64 vectors in order
  logic                  was_take;
  logic                  was_on;
  logic                  was_wr;
  logic [EL_STEER_W-1:0] was_index;
  logic [EL_STEER_W-1:0] was_wr_index;
  logic                  was_wr_half;

  always_ff @(posedge clk) begin
    was_take     <= take;
    was_on       <= sweep_on;
    was_wr       <= wr_valid;
    was_index    <= sweep_index;
    was_wr_index <= wr_index;
    was_wr_half  <= wr_half;
  end

  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !sweep_on);
  a_sweep_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    was_live && was_on && sweep_on |-> sweep_index == was_index + EL_STEER_W'(1));
  a_sweep_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    was_live && was_on && !sweep_on |-> was_index == '1 && !was_take);
  a_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    was_live && wr_valid && (wr_index != '0) |->
      was_wr && (wr_index == was_wr_index + EL_STEER_W'(1)) && (wr_half == was_wr_half));
  a_product_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_valid |-> (int'(wr_data.i) <= R_BOUND) && (int'(wr_data.i) >= -R_BOUND)
              && (int'(wr_data.q) <= R_BOUND) && (int'(wr_data.q) >= -R_BOUND));

  // Peaks are a sweep apart, so the refinement holds one detection at a time
  int unsigned since_peak;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_peak <= 1000;
    end else if (peak_valid) begin
      since_peak <= 0;
    end else if (since_peak < 1000) begin
      since_peak <= since_peak + 1;
    end
  end

  a_peak_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) peak_valid |-> since_peak >= N_EL_STEER);

  // Halves: swept only while free of the pair engine, handed over and freed once
  logic [EL_HALVES-1:0] engine_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_q <= '0;
    end else begin
      for (int half = 0; half < EL_HALVES; half++) begin
        if (det_valid && det_ready && (det_half == 1'(half))) begin
          engine_q[half] <= 1'b1;
        end else if (free_valid && (free_half == 1'(half))) begin
          engine_q[half] <= 1'b0;
        end
      end
    end
  end

  a_take_free_half :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !busy[take_half]);
  a_sweep_not_engine :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !engine_q[wr_half]);
  a_hand_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    det_valid |-> busy[det_half] && !engine_q[det_half]);
  a_free_engine :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> engine_q[free_half]);
  a_engine_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (engine_q & ~busy) == '0);

  // Large tables change only while the unit holds no detection
  a_table_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_wr && (tbl_id inside {TBL_EL_DIRECTION, TBL_EL_PAIR}) |->
      !open_q && (det_in == res_out) && !row_ready && (busy == '0));

  // Sink fields that no check reads
  logic unused_fields;

  assign unused_fields = ^{elem_data.value, elem_data.index, elem_data.noise, elem_data.ddm_exp};

endmodule
