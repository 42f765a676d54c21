// Elevation pair engine checker

module mrs_dmle_pairs_chk
  import mrs_pkg::*;
  import mrs_dmle_pkg::*;
(
  input logic                                           clk,
  input logic                                           rst_n,
  input logic                                           det_valid,
  input logic                                           det_ready,
  input logic                                           det_half,
  input logic                                           wr_valid,
  input logic                                           wr_half,
  input logic           [          1:0]                 rd_valid,
  input logic           [          1:0]                 rd_half,
  input logic           [          1:0][EL_STEER_W-1:0] rd_index,
  input logic                                           free_valid,
  input logic                                           free_half,
  input logic                                           best_valid,
  input logic                                           run,
  input mrs_dmle_ctl_t                                  lane_ctl   [EL_LANES],
  input logic           [ EL_LANES-1:0]                 tab_en,
  input logic                                           tab_wr,
  input logic           [EL_LANE_W-1:0]                 tab_wr_bank,
  input logic                                           tbl_wr,
  input logic           [ TBL_ID_W-1:0]                 tbl_id
);

  // From acceptance to the best pair: 256 lane cycles, the closing cycle, the
  // control chain to lane 7, its 18 stages and two registers of the merge
  localparam int unsigned LANE_DEPTH = 18;
  localparam int unsigned BEST_LAT = EL_TAU_LAST + 1 + EL_LANES + LANE_DEPTH + 2;
  localparam int unsigned STORE_LAT = 2;

  logic accept;

  assign accept = det_valid && det_ready;

  // Detection handshake
  mrs_hs_chk #(
    .W(1)
  ) u_det_hs (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(det_valid),
    .ready(det_ready),
    .data (det_half)
  );

  // Track the halves that the engine holds
  logic [EL_HALVES-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int h = 0; h < EL_HALVES; h++) begin
        if (accept && (det_half == 1'(h))) begin
          held[h] <= 1'b1;
        end else if (free_valid && (free_half == 1'(h))) begin
          held[h] <= 1'b0;
        end
      end
    end
  end

  a_det_free :
  assert property (@(posedge clk) disable iff (!rst_n) det_valid |-> !held[det_half]);
  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> held[free_half]);
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> !held[wr_half]);

  // Reads only from a held half, so never after the half is given back
  for (genvar p = 0; p < 2; p++) begin : g_stream
    a_read_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid[p] |-> held[rd_half[p]] || (accept && (det_half == rd_half[p])));
  end

  // The two streams always read different banks of the store
  a_store_banks :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid[0] && rd_valid[1] |-> rd_index[0][3] != rd_index[1][3]);

  // One access per pair-table bank per cycle. Bank k serves only lane k, and a
  // table write never shares the cycle of a read.
  a_table_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) tab_wr |-> !tab_en[tab_wr_bank]);

  // Every lane of a round reads the same r_c, the product on the broadcast
  logic [STORE_LAT-1:0][           1:0]                 read_valid_q;
  logic [STORE_LAT-1:0][           1:0][EL_STEER_W-1:0] read_index_q;
  logic [          1:0]                                 bcast_valid;
  logic [          1:0][EL_STEER_W-1:0]                 bcast_index;

  always_ff @(posedge clk) begin
    read_valid_q <= {read_valid_q[STORE_LAT-2:0], rd_valid};
    read_index_q <= {read_index_q[STORE_LAT-2:0], rd_index};
  end

  assign bcast_valid = read_valid_q[STORE_LAT-1];
  assign bcast_index = read_index_q[STORE_LAT-1];

  for (genvar k = 0; k < EL_LANES; k++) begin : g_lane
    logic [EL_STEER_W-1:0] row;
    logic [EL_STEER_W-1:0] column;

    assign row    = {lane_ctl[k].round, EL_LANE_W'(k)};
    assign column = row + EL_STEER_W'(lane_ctl[k].offset) + EL_STEER_W'(1);

    a_lane_column :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctl[k].pair |-> bcast_valid[lane_ctl[k].pair_sel]
        && (bcast_index[lane_ctl[k].pair_sel] == column));

    a_lane_row :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_ctl[k].load |-> bcast_valid[lane_ctl[k].load_sel]
        && (bcast_index[lane_ctl[k].load_sel][EL_LANE_W-1:0] == EL_LANE_W'(k)));

    if (k > 0) begin : g_same
      a_same_column :
      assert property (@(posedge clk) disable iff (!rst_n)
        lane_ctl[k].pair && lane_ctl[0].pair && (lane_ctl[k].round == lane_ctl[0].round)
          |-> column == g_lane[0].column);
    end
  end

  // One best pair per accepted detection, in order, at a fixed latency
  logic [1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 2'(accept) - 2'(best_valid);
    end
  end

  logic [BEST_LAT-1:0] accept_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accept_q <= '0;
    end else begin
      accept_q <= {accept_q[BEST_LAT-2:0], accept};
    end
  end

  a_best_latency :
  assert property (@(posedge clk) disable iff (!rst_n) best_valid == accept_q[BEST_LAT-1]);
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 2'd2);

  // Table 8 changes only while the engine holds no detection
  a_table_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    tbl_wr && (tbl_id == TBL_EL_PAIR) |-> !run && (outstanding == '0));

endmodule
