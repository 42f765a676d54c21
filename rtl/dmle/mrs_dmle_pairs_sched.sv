// Elevation pair schedule

module mrs_dmle_pairs_sched
  import mrs_pkg::*;
  import mrs_dmle_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic                                det_valid,
  output logic                                det_ready,
  input  logic                                det_half,
  output mrs_dmle_ctl_t                       ctl,
  output logic          [1:0]                 rd_valid,
  output logic          [1:0]                 rd_half,
  output logic          [1:0][EL_STEER_W-1:0] rd_index,
  output logic                                free_valid,
  output logic                                free_half
);

  // Lane 0 timeline: tau 32 j loads row 8 j, tau 32 j + 1 + t evaluates its
  // offset t, and tau 256 closes the detection. The next detection's tau 0
  // may share the cycle of tau 256.
  logic                              run;
  logic [              EL_TAU_W-1:0] tau;
  logic                              run_half;
  logic                              at_last;
  logic                              start;
  logic                              launch;
  logic [            EL_ROUND_W-1:0] launch_round;
  logic                              launch_half;
  logic [EL_ROUND_W+EL_OFFSET_W-1:0] tau_pair;

  assign at_last      = run && (tau == EL_TAU_W'(EL_TAU_LAST));
  assign det_ready    = !run || at_last;
  assign start        = det_valid && det_ready;
  assign launch       = start || (run && !at_last && (tau[EL_OFFSET_W-1:0] == '0));
  assign launch_round = start ? '0 : tau[EL_OFFSET_W+EL_ROUND_W-1:EL_OFFSET_W];
  assign launch_half  = start ? det_half : run_half;
  assign tau_pair     = (EL_ROUND_W + EL_OFFSET_W)'(tau - EL_TAU_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else if (start) begin
      run <= 1'b1;
    end else if (at_last) begin
      run <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tau      <= '0;
      run_half <= 1'b0;
    end else if (start) begin
      tau      <= EL_TAU_W'(1);
      run_half <= det_half;
    end else if (run) begin
      tau <= tau + EL_TAU_W'(1);
    end
  end

  // Lane 0 control, without offset 31 in rows 32 to 63
  always_comb begin
    ctl.round    = tau_pair[EL_ROUND_W+EL_OFFSET_W-1:EL_OFFSET_W];
    ctl.offset   = tau_pair[EL_OFFSET_W-1:0];
    ctl.pair     = run && !(ctl.round[EL_ROUND_W-1] && (ctl.offset == '1));
    ctl.pair_sel = ctl.round[0];
    ctl.load     = launch;
    ctl.load_sel = launch_round[0];
    ctl.last     = at_last;
  end

  // Read streams, one per round parity, each 40 products long. A stream
  // starts at the row of lane 0, so each lane also takes its own row from it.
  for (genvar p = 0; p < 2; p++) begin : g_stream
    logic                       on;
    logic [     EL_STEER_W-1:0] index;
    logic [EL_STREAM_CNT_W-1:0] count;
    logic                       half;
    logic                       launch_here;
    logic [     EL_STEER_W-1:0] first;

    assign launch_here = launch && (launch_round[0] == 1'(p));
    assign first       = {launch_round, EL_LANE_W'(0)};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        on <= 1'b0;
      end else if (launch_here) begin
        on <= 1'b1;
      end else if (count == EL_STREAM_CNT_W'(EL_STREAM_LEN - 1)) begin
        on <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        index <= '0;
        count <= '0;
        half  <= 1'b0;
      end else if (launch_here) begin
        index <= first + EL_STEER_W'(1);
        count <= EL_STREAM_CNT_W'(1);
        half  <= launch_half;
      end else if (on) begin
        index <= index + EL_STEER_W'(1);
        count <= count + EL_STREAM_CNT_W'(1);
      end
    end

    assign rd_valid[p] = launch_here || on;
    assign rd_index[p] = launch_here ? first : index;
    assign rd_half[p]  = launch_here ? launch_half : half;
  end

  // Give the half back in the cycle after its last read. The last round is
  // odd, so its products always come from stream 1.
  logic final_on;
  logic last_read;

  assign last_read = final_on && (g_stream[1].count == EL_STREAM_CNT_W'(EL_STREAM_LEN - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_on <= 1'b0;
    end else if (launch && (launch_round == '1)) begin
      final_on <= 1'b1;
    end else if (last_read) begin
      final_on <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid <= 1'b0;
      free_half  <= 1'b0;
    end else begin
      free_valid <= last_read;
      free_half  <= g_stream[1].half;
    end
  end

endmodule
