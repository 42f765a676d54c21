// Burst plan checker

module mrs_mem_agen_chk
  import mrs_pkg::*;
  import mrs_mem_pkg::*;
#(
  parameter mrs_mem_client_e CLIENT = CLIENT_RC_WRITE
) (
  input logic                       clk,
  input logic                       rst_n,
  input logic                       accept,
  input logic                       ctx_bfp,
  input logic [           LOOP_W:0] ctx_loops,
  input logic [           TX_W-1:0] ctx_slots,
  input logic                       a_valid,
  input logic                       b_ready,
  input logic                       plan_push,
  input logic [         BEAT_W-1:0] plan_beat,
  input logic [      AXI_LEN_W-1:0] plan_len,
  input logic [      AXI_LEN_W-1:0] plan_last_len,
  input logic [  BURST_INDEX_W-1:0] plan_last_burst,
  input logic [TRANSFER_BEAT_W-1:0] plan_last_beat
);

  localparam int PAGE_BEATS = 1 << BEAT_W;
  localparam int LAST_PAGE_BEAT = PAGE_BEATS - 1;

  logic            a_bfp_q;
  logic [LOOP_W:0] a_loops_q;
  logic [TX_W-1:0] a_slots_q;
  logic            b_bfp_q;
  logic [LOOP_W:0] b_loops_q;
  logic [TX_W-1:0] b_slots_q;
  int              loops;
  int              slots;
  int              beats;
  int              bursts;
  int              planned;

  // Follow the context of the addressed slot along the two stages
  always_ff @(posedge clk) begin
    if (accept) begin
      a_bfp_q   <= ctx_bfp;
      a_loops_q <= ctx_loops;
      a_slots_q <= ctx_slots;
    end
    if (b_ready && a_valid) begin
      b_bfp_q   <= a_bfp_q;
      b_loops_q <= a_loops_q;
      b_slots_q <= a_slots_q;
    end
  end

  // Beats and bursts that the layout gives the transfer
  always_comb begin
    loops = int'(b_loops_q);
    slots = int'(b_slots_q);
    case (CLIENT)
      CLIENT_TILE_READ: beats = b_bfp_q ? 4 * loops : TILE_BEATS;
      CLIENT_SNAP_READ: beats = b_bfp_q ? 4 * ((slots + 3) >> 2) : SNAP_BEATS;
      CLIENT_RING_WRITE: beats = 1;
      default: beats = RC_UNIT_BEATS;
    endcase
    bursts = int'(plan_last_burst) + 1;
    planned = (bursts == 1) ? int'(plan_last_len) + 1
                            : int'(plan_len) + 1 + (bursts - 2) * PAGE_BEATS + int'(plan_last_len) + 1;
  end

  // The register block commits only legal geometry
  if (CLIENT == CLIENT_TILE_READ) begin : g_loops
    a_loops_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      accept && ctx_bfp |-> ctx_loops inside {[1 : N_LOOP_MAX]});
  end

  if (CLIENT == CLIENT_SNAP_READ) begin : g_slots
    a_slots_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
      accept && ctx_bfp |-> ctx_slots inside {[1 : N_TX_MAX]});
  end

  // A plan covers exactly the transfer's beats
  a_plan_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_push |-> int'(plan_last_beat) + 1 == beats && planned == beats);

  // A BFP tile reads 4 N_l beats from its first page, in ceil(N_l / 32) bursts
  if (CLIENT == CLIENT_TILE_READ) begin : g_tile
    a_tile_start :
    assert property (@(posedge clk) disable iff (!rst_n) plan_push |-> plan_beat == '0);
    a_tile_bursts :
    assert property (@(posedge clk) disable iff (!rst_n)
      plan_push && b_bfp_q |-> bursts == (loops + 31) >> 5);
  end

  // Every burst stays inside its 4 KB page, and every one before the last ends there
  a_first_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_push && bursts == 1 |-> int'(plan_beat) + int'(plan_last_len) <= LAST_PAGE_BEAT);
  a_first_to_page_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_push && bursts > 1 |-> int'(plan_beat) + int'(plan_len) == LAST_PAGE_BEAT);
  a_last_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_push |-> int'(plan_last_len) <= LAST_PAGE_BEAT);

  // Only a snapshot starts inside a page and runs past its end
  if (CLIENT != CLIENT_TILE_READ) begin : g_short
    a_short_bursts :
    assert property (@(posedge clk) disable iff (!rst_n)
      plan_push |-> bursts <= ((CLIENT == CLIENT_SNAP_READ) ? 2 : 1));
  end

endmodule
