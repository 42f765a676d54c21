// DML1 refinement, interpolated peak and residual test

module mrs_dml_refine
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
#(
  parameter int unsigned INDEX_W = STEER_W
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      in_valid,
  input  logic        [INDEX_W-1:0] in_index,
  input  logic        [DML_P_W-1:0] pa,
  input  logic        [DML_P_W-1:0] pb,
  input  logic        [DML_P_W-1:0] pc,
  input  logic        [DML_P_W-1:0] energy,
  input  logic        [DML_P_W-1:0] limit1,
  input  logic        [LIMIT_W-1:0] limit_noise,
  input  logic                      read_error,
  output logic                      out_valid,
  output logic        [INDEX_W-1:0] index,
  output logic signed [ FRAC_W-1:0] frac,
  output logic                      edge_hit,
  output logic                      wanted,
  output logic        [DML_P_W-1:0] residual
);

  localparam int unsigned SUM_W = DML_P_W + 1;
  localparam int unsigned NUM_W = REF_W + MAG_FRAC_W;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned MAG_W9 = QUO_W;
  localparam int unsigned HALF_W = DML_P_W / 2;
  localparam int unsigned GP_W = HALF_W + MAG_FRAC_W;
  localparam int unsigned GAIN_SHIFT = 10;
  localparam int unsigned R1S_W = DML_P_W + 2;

  // One detection at a time: the stage registers below follow its token
  logic        [        7:0] stage_v;

  // Form sums and differences of the neighbours; the peak finder may start the
  // next sweep in the following cycle, so every input is taken here.
  logic        [  SUM_W-1:0] sum_ac;
  logic signed [  SUM_W-1:0] diff;
  logic                      at_edge;
  logic        [DML_P_W-1:0] peak;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      index   <= in_index;
      peak    <= pb;
      sum_ac  <= SUM_W'(pa) + SUM_W'(pc);
      diff    <= signed'(SUM_W'(pc)) - signed'(SUM_W'(pa));
      at_edge <= (in_index == '0) || (in_index == '1);
    end
  end

  // Curvature and slope magnitude
  logic [DML_P_W-1:0] curve;
  logic [DML_P_W-1:0] slope;
  logic               rising;
  logic [  SUM_W-1:0] twice_peak;

  assign twice_peak = {peak, 1'b0};

  always_ff @(posedge clk) begin
    if (stage_v[0]) begin
      curve  <= DML_P_W'(twice_peak - sum_ac);
      slope  <= diff[SUM_W-1] ? DML_P_W'(-diff) : DML_P_W'(diff);
      rising <= (diff > 0);
    end
  end

  // Shift both to 16 bits for the divider
  logic [SHIFT_W-1:0] norm_shift;
  logic [SHIFT_W-1:0] norm_shift_q;
  logic               flat;

  always_comb begin
    norm_shift = '0;
    for (int b = REF_W; b < DML_P_W; b++) begin
      if (curve[b]) begin
        norm_shift = SHIFT_W'(b - REF_W + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_v[1]) begin
      norm_shift_q <= norm_shift;
      flat         <= (curve == '0);
    end
  end

  logic [REF_W-1:0] den;
  logic [REF_W-1:0] num;

  assign den = REF_W'(curve >> norm_shift_q);
  assign num = REF_W'(slope >> norm_shift_q);

  logic             div_valid;
  logic [QUO_W-1:0] quotient;
  logic             div_tag;

  mrs_div #(
    .N_W  (NUM_W),
    .D_W  (REF_W),
    .Q_W  (QUO_W),
    .TAG_W(1)
  ) u_div (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (stage_v[2]),
    .numerator  ({num, MAG_FRAC_W'(0)}),
    .denominator(den),
    .in_tag     (1'b0),
    .out_valid  (div_valid),
    .quotient   (quotient),
    .out_tag    (div_tag)
  );

  logic unused_tag;

  assign unused_tag = div_tag;

  // Round the offset and clamp it to the field
  logic [MAG_W9-1:0] mag;
  logic [MAG_W9-1:0] mag_round;

  assign mag_round = (flat || at_edge) ? '0 : MAG_W9'((quotient + MAG_W9'(1)) >> 1);

  always_ff @(posedge clk) begin
    if (div_valid) begin
      mag <= mag_round;
      if (rising) begin
        frac <= (mag_round > MAG_W9'(127)) ? FRAC_W'(127) : FRAC_W'(mag_round);
      end else begin
        frac <= FRAC_W'(-mag_round);
      end
      edge_hit <= at_edge;
    end
  end

  // Interpolated peak power
  logic        [   GP_W-1:0] gain_hi;
  logic        [   GP_W-1:0] gain_lo;
  logic        [DML_P_W-1:0] gain;
  logic        [  SUM_W-1:0] p1;
  logic signed [  R1S_W-1:0] r1s;

  always_ff @(posedge clk) begin
    if (stage_v[3]) begin
      gain_hi <= GP_W'(slope[DML_P_W-1:HALF_W]) * GP_W'(mag);
      gain_lo <= GP_W'(slope[HALF_W-1:0]) * GP_W'(mag);
    end
    if (stage_v[4]) begin
      gain <= (DML_P_W'(gain_hi) << (HALF_W - GAIN_SHIFT)) + DML_P_W'(gain_lo >> GAIN_SHIFT);
    end
    if (stage_v[5]) begin
      p1 <= SUM_W'(peak) + SUM_W'(gain);
    end
    if (stage_v[6]) begin
      r1s <= signed'(R1S_W'(energy)) - signed'(R1S_W'(p1));
    end
  end

  // Residual test
  logic [DML_P_W-1:0] r1;

  assign r1 = r1s[R1S_W-1] ? '0 : DML_P_W'(r1s);

  always_ff @(posedge clk) begin
    if (stage_v[7]) begin
      residual <= r1;
      wanted   <= !read_error && !edge_hit && (r1 > limit1) && (LIMIT_W'(r1) > limit_noise);
    end
  end

  // Token through the stages; the divider sits between stages 2 and 3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_v   <= '0;
      out_valid <= 1'b0;
    end else begin
      stage_v[0] <= in_valid;
      stage_v[1] <= stage_v[0];
      stage_v[2] <= stage_v[1];
      stage_v[3] <= div_valid;
      stage_v[4] <= stage_v[3];
      stage_v[5] <= stage_v[4];
      stage_v[6] <= stage_v[5];
      stage_v[7] <= stage_v[6];
      out_valid  <= stage_v[7];
    end
  end

endmodule
