// Elevation pair lane

module mrs_dmle_lane
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
  import mrs_dmle_pkg::*;
(
  input  logic                                     clk,
  input  logic                                     rst_n,
  input  mrs_dmle_ctl_t                            ctl,
  input  mrs_dmle_pair_t                           entry,
  input  mrs_dml_prod_t  [       1:0]              bcast_r,
  input  logic           [       1:0][DML_P_W-1:0] bcast_p,
  output mrs_dmle_ctl_t                            cost_ctl,
  output logic           [COST_W-1:0]              cost
);

  localparam int unsigned DEPTH = 18;
  localparam int unsigned ROW_STAGE = 5;
  localparam int unsigned POWER_STAGE = POWER_LAT;
  localparam int unsigned GAIN_STAGE = 14;

  // Control and gain follow the pair down the lane
  mrs_dmle_ctl_t                 ctl_q [     DEPTH+1];
  logic          [EL_GAIN_W-1:0] gain_q[GAIN_STAGE+1];

  assign ctl_q[0]  = ctl;
  assign gain_q[0] = entry.gain;

  for (genvar d = 0; d < DEPTH; d++) begin : g_ctl
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctl_q[d+1] <= '0;
      end else begin
        ctl_q[d+1] <= ctl_q[d];
      end
    end
  end

  for (genvar d = 0; d < GAIN_STAGE; d++) begin : g_gain
    always_ff @(posedge clk) begin
      gain_q[d+1] <= gain_q[d];
    end
  end

  // Row product, taken from the stream as the row starts. The previous row's
  // last pair may still be in the multiplier, so the copy waits.
  mrs_dml_prod_t r_pend;
  mrs_dml_prod_t r_row;
  mrs_dml_prod_t r_col;

  assign r_col = bcast_r[ctl.pair_sel];

  always_ff @(posedge clk) begin
    if (ctl.load) begin
      r_pend <= bcast_r[ctl.load_sel];
    end
    if (ctl_q[ROW_STAGE].load) begin
      r_row <= r_pend;
    end
  end

  // Cross term times r_c. The low 9 bits of r_c are multiplied apart, to keep
  // every add below 32 bits.
  localparam int unsigned COL_LOW_W = 9;

  logic signed [VFULL_W-1:0] v_full_i;
  logic signed [VFULL_W-1:0] v_full_q;

  mrs_cmul #(
    .A_W    (BETA_W),
    .B_W    (DML_R_W),
    .B_LOW_W(COL_LOW_W)
  ) u_cmul (
    .clk (clk),
    .en  (1'b1),
    .a_re(entry.beta_i),
    .a_im(entry.beta_q),
    .b_re(r_col.i),
    .b_im(r_col.q),
    .p_re(v_full_i),
    .p_im(v_full_q)
  );

  // Round and saturate
  localparam int unsigned VR_W = VFULL_W - BETA_FRAC;
  localparam logic signed [VFULL_W-1:0] V_HALF = VFULL_W'(1) <<< (BETA_FRAC - 1);
  localparam logic signed [VR_W-1:0] V_MAX = VR_W'((1 <<< (DML_R_W - 1)) - 1);
  localparam logic signed [VR_W-1:0] V_MIN = -VR_W'(1 <<< (DML_R_W - 1));

  logic signed [   VR_W-1:0] v_round_i;
  logic signed [   VR_W-1:0] v_round_q;
  logic signed [DML_R_W-1:0] v_i;
  logic signed [DML_R_W-1:0] v_q;

  assign v_round_i = VR_W'((v_full_i + V_HALF) >>> BETA_FRAC);
  assign v_round_q = VR_W'((v_full_q + V_HALF) >>> BETA_FRAC);

  always_ff @(posedge clk) begin
    if (v_round_i > V_MAX) begin
      v_i <= DML_R_W'(V_MAX);
    end else if (v_round_i < V_MIN) begin
      v_i <= DML_R_W'(V_MIN);
    end else begin
      v_i <= DML_R_W'(v_round_i);
    end
  end

  always_ff @(posedge clk) begin
    if (v_round_q > V_MAX) begin
      v_q <= DML_R_W'(V_MAX);
    end else if (v_round_q < V_MIN) begin
      v_q <= DML_R_W'(V_MIN);
    end else begin
      v_q <= DML_R_W'(v_round_q);
    end
  end

  // Real part of conj(r_a) v
  logic signed [DOT_W-1:0] dot_i;
  logic signed [DOT_W-1:0] dot_q;
  logic signed [  W_W-1:0] w;

  mrs_dml_mul #(
    .A_W       (DML_R_W),
    .B_W       (DML_R_W),
    .SUM_STAGES(2)
  ) u_mul_i (
    .clk(clk),
    .a  (r_row.i),
    .b  (v_i),
    .p  (dot_i)
  );

  mrs_dml_mul #(
    .A_W       (DML_R_W),
    .B_W       (DML_R_W),
    .SUM_STAGES(2)
  ) u_mul_q (
    .clk(clk),
    .a  (r_row.q),
    .b  (v_q),
    .p  (dot_q)
  );

  mrs_dml_wadd #(
    .W   (W_W),
    .LO_W(19)
  ) u_dot_sum (
    .clk(clk),
    .a  (W_W'(dot_i)),
    .b  (W_W'(dot_q)),
    .s  (w)
  );

  // Powers of both products
  logic [DML_P_W-1:0] p_col;
  logic [DML_P_W-1:0] p_pend;
  logic [DML_P_W-1:0] p_row;
  logic [SIGMA_W-1:0] p_sum;
  logic [SIGMA_W-1:0] p_sum_q[2];

  always_ff @(posedge clk) begin
    p_col <= bcast_p[ctl_q[POWER_STAGE].pair_sel];
    if (ctl_q[POWER_STAGE].load) begin
      p_pend <= bcast_p[ctl_q[POWER_STAGE].load_sel];
    end
    if (ctl_q[POWER_STAGE+1].load) begin
      p_row <= p_pend;
    end
  end

  mrs_dml_wadd #(
    .W   (SIGMA_W),
    .LO_W(SIGMA_W / 2)
  ) u_p_sum (
    .clk(clk),
    .a  (SIGMA_W'(p_row)),
    .b  (SIGMA_W'(p_col)),
    .s  (p_sum)
  );

  // Wait for the cross term
  always_ff @(posedge clk) begin
    p_sum_q[0] <= p_sum;
    p_sum_q[1] <= p_sum_q[0];
  end

  // Pair fit before the gain
  logic signed [SIGMA_RAW_W-1:0] sigma_raw;
  logic        [    SIGMA_W-1:0] sigma;

  mrs_dml_wadd #(
    .W   (SIGMA_RAW_W),
    .LO_W(19),
    .SUB (1'b1)
  ) u_sigma (
    .clk(clk),
    .a  (signed'(SIGMA_RAW_W'(p_sum_q[1]))),
    .b  (w >>> 1),
    .s  (sigma_raw)
  );

  always_ff @(posedge clk) begin
    sigma <= sigma_raw[SIGMA_RAW_W-1] ? '0 : SIGMA_W'(sigma_raw);
  end

  // Gain product sigma * g from four partial products of at most 17 x 9 bits.
  // The product's low 9 bits never reach bit 13, so they are not kept.
  localparam int unsigned SIGMA_LOW_W = 16;
  localparam int unsigned SIGMA_HIGH_W = SIGMA_W - SIGMA_LOW_W;
  localparam int unsigned GAIN_LOW_W = 9;
  localparam int unsigned GAIN_HIGH_W = EL_GAIN_W - GAIN_LOW_W;
  localparam int unsigned PART_W = SIGMA_W + GAIN_LOW_W;
  localparam int unsigned FULL_W = SIGMA_W + EL_GAIN_W;
  localparam int unsigned CUT = 30;
  localparam int unsigned LOW_SUM_W = CUT - GAIN_LOW_W;
  localparam int unsigned HIGH_SUM_W = FULL_W - CUT;
  localparam int unsigned KEEP_W = COST_W - (CUT - EL_GAIN_FRAC);
  localparam int unsigned DROP_W = EL_GAIN_FRAC - GAIN_LOW_W;

  logic [SIGMA_LOW_W+GAIN_LOW_W-1:0] part_ll;
  logic [SIGMA_HIGH_W+GAIN_LOW_W-1:0] part_hl;
  logic [SIGMA_LOW_W+GAIN_HIGH_W-1:0] part_lh;
  logic [SIGMA_HIGH_W+GAIN_HIGH_W-1:0] part_hh;
  logic [PART_W-GAIN_LOW_W-1:0] gain_low;
  logic [PART_W-1:0] gain_high;

  // Form partial products
  always_ff @(posedge clk) begin
    part_ll <= sigma[SIGMA_LOW_W-1:0] * gain_q[GAIN_STAGE][GAIN_LOW_W-1:0];
    part_hl <= sigma[SIGMA_W-1:SIGMA_LOW_W] * gain_q[GAIN_STAGE][GAIN_LOW_W-1:0];
    part_lh <= sigma[SIGMA_LOW_W-1:0] * gain_q[GAIN_STAGE][EL_GAIN_W-1:GAIN_LOW_W];
    part_hh <= sigma[SIGMA_W-1:SIGMA_LOW_W] * gain_q[GAIN_STAGE][EL_GAIN_W-1:GAIN_LOW_W];
  end

  // Join them into sigma times each part of the gain
  always_ff @(posedge clk) begin
    gain_low <= {
      part_hl + (SIGMA_HIGH_W + GAIN_LOW_W)'(part_ll[SIGMA_LOW_W+GAIN_LOW_W-1:SIGMA_LOW_W]),
      part_ll[SIGMA_LOW_W-1:GAIN_LOW_W]
    };
    gain_high <= {
      part_hh + (SIGMA_HIGH_W + GAIN_HIGH_W)'(part_lh[SIGMA_LOW_W+GAIN_HIGH_W-1:SIGMA_LOW_W]),
      part_lh[SIGMA_LOW_W-1:0]
    };
  end

  // Add the two below bit 30 of the product first, then above it with the carry
  logic [   LOW_SUM_W:0] low_sum;
  logic [PART_W-CUT-1:0] low_top;
  logic [HIGH_SUM_W-1:0] high_top;
  logic [HIGH_SUM_W-1:0] high_sum;

  always_ff @(posedge clk) begin
    low_sum  <= (LOW_SUM_W + 1)'(gain_low[LOW_SUM_W-1:0]) + (LOW_SUM_W + 1)'(gain_high[LOW_SUM_W-1:0]);
    low_top <= gain_low[PART_W-GAIN_LOW_W-1:LOW_SUM_W];
    high_top <= gain_high[PART_W-1:LOW_SUM_W];
  end

  assign high_sum = high_top + HIGH_SUM_W'(low_top) + HIGH_SUM_W'(low_sum[LOW_SUM_W]);

  // Drop the 13 fraction bits of the gain and saturate
  always_ff @(posedge clk) begin
    if (high_sum[HIGH_SUM_W-1:KEEP_W] != '0) begin
      cost <= '1;
    end else begin
      cost <= {high_sum[KEEP_W-1:0], low_sum[LOW_SUM_W-1:DROP_W]};
    end
  end

  // Bits 12 to 0 of the product are dropped, and bits 12 to 9 only carry
  logic unused_fraction;

  assign unused_fraction = &{1'b0, part_ll[GAIN_LOW_W-1:0], low_sum[DROP_W-1:0]};

  assign cost_ctl = ctl_q[DEPTH];

endmodule
