// One-versus-two decision

module mrs_dml2_decide
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
(
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         in_valid,
  input  logic          [  COST_W-1:0] cost,
  input  logic          [ STEER_W-1:0] row,
  input  logic          [OFFSET_W-1:0] offset,
  input  logic          [ DML_P_W-1:0] energy,
  input  logic          [ DML_P_W-1:0] residual,
  input  logic          [   TAU_W-1:0] tau2,
  output logic                         out_valid,
  output mrs_dml2_res_t                result
);

  localparam int unsigned R2S_W = DML_P_W + 1;
  localparam int unsigned HALF_W = DML_P_W / 2;
  localparam int unsigned TAU_FRAC = 12;
  localparam int unsigned SAT_BIT = DML_P_W - (HALF_W - TAU_FRAC);

  logic        [        2:0] stage_v;

  // Residual of the best pair, and the pair's second index
  logic signed [  R2S_W-1:0] r2s;
  logic        [DML_P_W-1:0] r2;
  logic        [STEER_W-1:0] first;
  logic        [STEER_W-1:0] other;

  assign r2s = signed'(R2S_W'(energy)) - signed'(R2S_W'(cost));

  // Clamp here, so the sign bit does not fan out into the multipliers
  always_ff @(posedge clk) begin
    if (in_valid) begin
      r2    <= r2s[R2S_W-1] ? '0 : DML_P_W'(r2s);
      first <= row;
      other <= row + STEER_W'(offset) + STEER_W'(1);
    end
  end

  // Scale the pair residual by tau2
  logic [DML_P_W-1:0] prod_hi;
  logic [DML_P_W-1:0] prod_lo;

  always_ff @(posedge clk) begin
    if (stage_v[0]) begin
      prod_hi <= DML_P_W'(r2[DML_P_W-1:HALF_W]) * DML_P_W'(tau2);
      prod_lo <= DML_P_W'(r2[HALF_W-1:0]) * DML_P_W'(tau2);
    end
  end

  logic [DML_P_W:0] limit_sum;
  logic [DML_P_W:0] limit2;

  assign limit_sum = ((DML_P_W + 1)'(prod_hi[SAT_BIT-1:0]) << (HALF_W - TAU_FRAC))
                   + (DML_P_W + 1)'(prod_lo >> TAU_FRAC);

  always_ff @(posedge clk) begin
    if (stage_v[1]) begin
      limit2 <= (prod_hi[DML_P_W-1:SAT_BIT] != '0) ? '1 : limit_sum;
    end
  end

  // Decide and order the pair
  always_ff @(posedge clk) begin
    if (stage_v[2]) begin
      result.two     <= ((DML_P_W + 1)'(residual) > limit2);
      result.index_a <= (first < other) ? first : other;
      result.index_b <= (first < other) ? other : first;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_v   <= '0;
      out_valid <= 1'b0;
    end else begin
      stage_v   <= {stage_v[1:0], in_valid};
      out_valid <= stage_v[2];
    end
  end

endmodule
