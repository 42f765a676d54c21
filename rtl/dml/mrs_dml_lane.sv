// DML2 pair lane

module mrs_dml_lane
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
#(
  parameter int unsigned LANE = 0
) (
  input  logic                             clk,
  input  logic                             rst_n,
  input  mrs_dml_ctl_t                     ctl,
  input  mrs_dml_pair_t                    entry,
  input  mrs_dml_prod_t [1:0]              bcast_r,
  input  logic          [1:0][DML_P_W-1:0] bcast_p,
  input  mrs_dml_best_t                    red_in,
  output mrs_dml_best_t                    red_out,
  output logic                             red_valid
);

  localparam int unsigned DEPTH = 15;
  localparam int unsigned P_STAGE = POWER_LAT;
  localparam int unsigned HALF_W = 16;
  localparam int unsigned HI_P_W = SIGMA_W - HALF_W + GAIN_W;
  localparam int unsigned LO_P_W = HALF_W + GAIN_W;
  localparam int unsigned SAT_BIT = COST_W - (HALF_W - GAIN_FRAC);

  // Control and gain follow the pair down the lane
  mrs_dml_ctl_t              ctl_q [DEPTH+1];
  logic         [GAIN_W-1:0] gain_q[DEPTH+1];

  assign ctl_q[0]  = ctl;
  assign gain_q[0] = entry.gain;

  for (genvar d = 0; d < DEPTH; d++) begin : g_pipe
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ctl_q[d+1] <= '0;
      end else begin
        ctl_q[d+1] <= ctl_q[d];
      end
    end

    always_ff @(posedge clk) begin
      gain_q[d+1] <= gain_q[d];
    end
  end

  // Row product, taken from the stream as the row starts
  mrs_dml_prod_t r_pend;
  mrs_dml_prod_t r_row;
  mrs_dml_prod_t r_b;

  assign r_b = bcast_r[ctl.pair_sel];

  always_ff @(posedge clk) begin
    if (ctl.load) begin
      r_pend <= bcast_r[ctl.load_sel];
    end
    if (ctl_q[4].load) begin
      r_row <= r_pend;
    end
  end

  // Cross term times r_b
  logic signed [VFULL_W-1:0] v_full_i;
  logic signed [VFULL_W-1:0] v_full_q;

  mrs_cmul #(
    .A_W(BETA_W),
    .B_W(DML_R_W)
  ) u_cmul (
    .clk (clk),
    .en  (1'b1),
    .a_re(entry.beta_i),
    .a_im(entry.beta_q),
    .b_re(r_b.i),
    .b_im(r_b.q),
    .p_re(v_full_i),
    .p_im(v_full_q)
  );

  // Round and saturate
  localparam int unsigned VR_W = VFULL_W - BETA_FRAC;
  localparam logic signed [VFULL_W-1:0] V_HALF = VFULL_W'(1) <<< (BETA_FRAC - 1);

  logic signed [VR_W-1:0]    v_round_i;
  logic signed [VR_W-1:0]    v_round_q;
  logic signed [DML_R_W-1:0] v_i;
  logic signed [DML_R_W-1:0] v_q;

  function automatic logic signed [DML_R_W-1:0] sat_r(input logic signed [VR_W-1:0] value);
    if (value > VR_W'((1 <<< (DML_R_W - 1)) - 1)) begin
      return DML_R_W'((1 <<< (DML_R_W - 1)) - 1);
    end else if (value < -VR_W'(1 <<< (DML_R_W - 1))) begin
      return -DML_R_W'(1 <<< (DML_R_W - 1));
    end
    return DML_R_W'(value);
  endfunction

  assign v_round_i = VR_W'((v_full_i + V_HALF) >>> BETA_FRAC);
  assign v_round_q = VR_W'((v_full_q + V_HALF) >>> BETA_FRAC);

  always_ff @(posedge clk) begin
    v_i <= sat_r(v_round_i);
    v_q <= sat_r(v_round_q);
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
  logic [DML_P_W-1:0] p_b;
  logic [DML_P_W-1:0] p_pend;
  logic [DML_P_W-1:0] p_row;
  logic [SIGMA_W-1:0] p_sum;
  logic [SIGMA_W-1:0] p_sum_q;

  always_ff @(posedge clk) begin
    p_b <= bcast_p[ctl_q[P_STAGE].pair_sel];
    if (ctl_q[P_STAGE].load) begin
      p_pend <= bcast_p[ctl_q[P_STAGE].load_sel];
    end
    if (ctl_q[P_STAGE+1].load) begin
      p_row <= p_pend;
    end
  end

  mrs_dml_wadd #(
    .W   (SIGMA_W),
    .LO_W(SIGMA_W / 2)
  ) u_p_sum (
    .clk(clk),
    .a  (SIGMA_W'(p_row)),
    .b  (SIGMA_W'(p_b)),
    .s  (p_sum)
  );

  // Wait for the cross term
  always_ff @(posedge clk) begin
    p_sum_q <= p_sum;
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
    .a  (signed'(SIGMA_RAW_W'(p_sum_q))),
    .b  (w >>> 1),
    .s  (sigma_raw)
  );

  always_ff @(posedge clk) begin
    sigma <= sigma_raw[SIGMA_RAW_W-1] ? '0 : SIGMA_W'(sigma_raw);
  end

  // Apply the gain
  logic [HI_P_W-1:0] gain_hi;
  logic [LO_P_W-1:0] gain_lo;
  logic [  COST_W:0] cost_sum;
  logic [COST_W-1:0] cost;

  always_ff @(posedge clk) begin
    gain_hi <= HI_P_W'(sigma[SIGMA_W-1:HALF_W]) * HI_P_W'(gain_q[13]);
    gain_lo <= LO_P_W'(sigma[HALF_W-1:0]) * LO_P_W'(gain_q[13]);
  end

  assign cost_sum = ((COST_W + 1)'(gain_hi[SAT_BIT-1:0]) << (HALF_W - GAIN_FRAC))
                  + (COST_W + 1)'(gain_lo >> GAIN_FRAC);

  always_ff @(posedge clk) begin
    if ((gain_hi[HI_P_W-1:SAT_BIT] != '0) || cost_sum[COST_W]) begin
      cost <= '1;
    end else begin
      cost <= cost_sum[COST_W-1:0];
    end
  end

  // Lane maximum; equal costs keep the earlier pair
  mrs_dml_best_t                best;
  logic                         cost_pair;
  logic                         cost_last;
  logic          [ STEER_W-1:0] cost_row;
  logic          [OFFSET_W-1:0] cost_offset;

  assign cost_pair   = ctl_q[DEPTH].pair;
  assign cost_last   = ctl_q[DEPTH].last;
  assign cost_row    = {ctl_q[DEPTH].round, LANE_W'(LANE)};
  assign cost_offset = ctl_q[DEPTH].offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      best.valid <= 1'b0;
    end else if (cost_last) begin
      best.valid <= 1'b0;
    end else if (cost_pair && (!best.valid || (cost > best.cost))) begin
      best.valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cost_pair && (!best.valid || (cost > best.cost))) begin
      best.cost   <= cost;
      best.row    <= cost_row;
      best.offset <= cost_offset;
    end
  end

  // Merge with the lanes before; equal costs keep the lower row
  logic take_own;

  assign take_own = best.valid && (!red_in.valid || (best.cost > red_in.cost)
                 || ((best.cost == red_in.cost) && (best.row < red_in.row)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      red_valid     <= 1'b0;
      red_out.valid <= 1'b0;
    end else begin
      red_valid <= cost_last;
      if (cost_last) begin
        red_out.valid <= best.valid || red_in.valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cost_last) begin
      red_out.cost   <= take_own ? best.cost : red_in.cost;
      red_out.row    <= take_own ? best.row : red_in.row;
      red_out.offset <= take_own ? best.offset : red_in.offset;
    end
  end

endmodule
