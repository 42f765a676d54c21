// DML2 pair schedule

module mrs_dml2_sched
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
(
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic                                          req_valid,
  input  logic         [DML_SLOT_W-1:0]                 req_slot,
  input  logic                                          credit_ok,
  output logic                                          start,
  output mrs_dml_ctl_t                                  ctl,
  output logic         [           1:0]                 rd_valid,
  output logic         [           1:0][DML_SLOT_W-1:0] rd_slot,
  output logic         [           1:0][   STEER_W-1:0] rd_index
);

  // Lane 0 timeline: tau 0 loads row 0, tau 128 j + 1 + t evaluates offset t
  // of row j, and tau 1024 closes the detection. The next detection's tau 0
  // may share the cycle of tau 1024.
  logic                        run;
  logic [       TAU_CNT_W-1:0] tau;
  logic [      DML_SLOT_W-1:0] run_slot;
  logic                        at_last;
  logic                        launch;
  logic [         ROUND_W-1:0] launch_round;
  logic [      DML_SLOT_W-1:0] launch_slot;
  logic [OFFSET_W+ROUND_W-1:0] tau_pair;

  assign at_last      = run && (tau == TAU_CNT_W'(TAU_LAST));
  assign start        = req_valid && credit_ok && (!run || at_last);
  assign launch       = start || (run && !at_last && (tau[OFFSET_W-1:0] == '0));
  assign launch_round = start ? '0 : tau[OFFSET_W+ROUND_W-1:OFFSET_W];
  assign launch_slot  = start ? req_slot : run_slot;
  assign tau_pair     = (OFFSET_W + ROUND_W)'(tau - TAU_CNT_W'(1));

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
      run_slot <= '0;
    end else if (start) begin
      tau      <= TAU_CNT_W'(1);
      run_slot <= req_slot;
    end else if (run) begin
      tau <= tau + TAU_CNT_W'(1);
    end
  end

  // Lane 0 control; rows 128 to 255 leave out offset 127
  always_comb begin
    ctl.round    = tau_pair[OFFSET_W+ROUND_W-1:OFFSET_W];
    ctl.offset   = tau_pair[OFFSET_W-1:0];
    ctl.pair     = run && !(ctl.round[ROUND_W-1] && (ctl.offset == '1));
    ctl.pair_sel = ctl.round[0];
    ctl.load     = launch;
    ctl.load_sel = launch_round[0];
    ctl.last     = at_last;
  end

  // Read streams, one per round parity, each 160 entries long
  for (genvar p = 0; p < 2; p++) begin : g_stream
    logic                    on;
    logic [     STEER_W-1:0] index;
    logic [STREAM_CNT_W-1:0] count;
    logic [  DML_SLOT_W-1:0] slot;
    logic                    launch_here;
    logic [     STEER_W-1:0] first;

    assign launch_here = launch && (launch_round[0] == 1'(p));
    assign first       = {launch_round, LANE_W'(0)};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        on <= 1'b0;
      end else if (launch_here) begin
        on <= 1'b1;
      end else if (count == STREAM_CNT_W'(STREAM_LEN - 1)) begin
        on <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        index <= '0;
        count <= '0;
        slot  <= '0;
      end else if (launch_here) begin
        index <= first + STEER_W'(1);
        count <= STREAM_CNT_W'(1);
        slot  <= launch_slot;
      end else if (on) begin
        index <= index + STEER_W'(1);
        count <= count + STREAM_CNT_W'(1);
      end
    end

    assign rd_valid[p] = launch_here || on;
    assign rd_index[p] = launch_here ? first : index;
    assign rd_slot[p]  = launch_here ? launch_slot : slot;
  end

endmodule
