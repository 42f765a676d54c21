// Range FFT twiddle multiply

module mrs_range_fft_twiddle #(
  parameter int unsigned PAIR = 0,
  parameter int unsigned DATA_W = 24,
  parameter logic [7:0] POS_RESET = '0
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     en,
  input  logic signed [DATA_W-1:0] in_re,
  input  logic signed [DATA_W-1:0] in_im,
  input  logic                     in_flag,
  output logic signed [DATA_W-1:0] out_re,
  output logic signed [DATA_W-1:0] out_im,
  output logic                     out_flag
);

  // The data word is split at bit 12 and the twiddle factor at bit 8, so that
  // each partial multiplier is no wider than 13 x 9 bits. A 13 x 16 bit product
  // in one stage met the clock by only a few picoseconds.
  localparam int unsigned TW_W = 16;
  localparam int unsigned TW_FRAC = 14;
  localparam int unsigned TW_LOW_W = 8;
  localparam int unsigned LOW_W = 12;
  localparam int unsigned HIGH_W = DATA_W - LOW_W;
  localparam int unsigned HIGH_P_W = HIGH_W + TW_W + 1;
  localparam int unsigned LOW_P_W = LOW_W + 1 + TW_W + 1;
  localparam int unsigned JOIN_W = HIGH_P_W + 2;
  localparam int unsigned REST_BITS = TW_FRAC - LOW_W;
  localparam int unsigned ROUND_W = JOIN_W - REST_BITS;
  localparam int unsigned CMUL_LAT = 4;
  localparam int unsigned LATENCY = CMUL_LAT + 2;
  localparam int unsigned BLOCK_LOG = 8 - 2 * PAIR;
  localparam int unsigned QUARTER_LOG = BLOCK_LOG - 2;

  logic        [            7:0] position;
  logic        [QUARTER_LOG-1:0] n3;
  logic        [            1:0] k;
  logic        [            7:0] index_base;
  logic        [            7:0] index;
  logic signed [       TW_W-1:0] tw_cos;
  logic signed [       TW_W-1:0] tw_sin;
  logic signed [   HIGH_P_W-1:0] high_re;
  logic signed [   HIGH_P_W-1:0] high_im;
  logic signed [    LOW_P_W-1:0] low_re;
  logic signed [    LOW_P_W-1:0] low_im;
  logic signed [     JOIN_W-1:0] join_re;
  logic signed [     JOIN_W-1:0] join_im;
  logic signed [    ROUND_W-1:0] round_re;
  logic signed [    ROUND_W-1:0] round_im;
  logic        [    LATENCY-2:0] flag_pipe;
  logic        [            1:0] clamp;
  logic signed [     DATA_W-1:0] sat_re;
  logic signed [     DATA_W-1:0] sat_im;

  // Block position of the input
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position <= POS_RESET;
    end else if (en) begin
      position <= position + 1'b1;
    end
  end

  // Twiddle index 4^PAIR * n3 * (k1 + 2 k2)
  assign n3 = position[QUARTER_LOG-1:0];
  assign k  = {position[QUARTER_LOG], position[QUARTER_LOG+1]};

  always_comb begin
    unique case (k)
      2'd0: index_base = '0;
      2'd1: index_base = 8'(n3);
      2'd2: index_base = 8'({n3, 1'b0});
      default: index_base = 8'(n3) + 8'({n3, 1'b0});
    endcase
  end

  assign index = index_base << (2 * PAIR);

  mrs_range_fft_twiddle_rom u_rom (
    .index    (index),
    .cos_value(tw_cos),
    .sin_value(tw_sin)
  );

  // Partial products of the upper and lower data bits
  mrs_cmul #(
    .A_W    (HIGH_W),
    .B_W    (TW_W),
    .B_LOW_W(TW_LOW_W)
  ) u_cmul_high (
    .clk (clk),
    .en  (en),
    .a_re(in_re[DATA_W-1:LOW_W]),
    .a_im(in_im[DATA_W-1:LOW_W]),
    .b_re(tw_cos),
    .b_im(tw_sin),
    .p_re(high_re),
    .p_im(high_im)
  );

  mrs_cmul #(
    .A_W    (LOW_W + 1),
    .B_W    (TW_W),
    .B_LOW_W(TW_LOW_W)
  ) u_cmul_low (
    .clk (clk),
    .en  (en),
    .a_re({1'b0, in_re[LOW_W-1:0]}),
    .a_im({1'b0, in_im[LOW_W-1:0]}),
    .b_re(tw_cos),
    .b_im(tw_sin),
    .p_re(low_re),
    .p_im(low_im)
  );

  // Join the partial products above the low data bits. The low product bits
  // below LOW_W cannot carry into the rounded result, because the rounding half
  // sits above them, so they are dropped here to keep each add short.
  always_ff @(posedge clk) begin
    if (en) begin
      join_re <= JOIN_W'(high_re) + JOIN_W'(low_re >>> LOW_W);
      join_im <= JOIN_W'(high_im) + JOIN_W'(low_im >>> LOW_W);
    end
  end

  // Round off the rest of the twiddle fraction and saturate
  assign round_re = ROUND_W'((join_re + JOIN_W'(2 ** (REST_BITS - 1))) >>> REST_BITS);
  assign round_im = ROUND_W'((join_im + JOIN_W'(2 ** (REST_BITS - 1))) >>> REST_BITS);

  mrs_range_fft_scale #(
    .IN_W (ROUND_W),
    .OUT_W(DATA_W)
  ) u_sat_re (
    .shift    (1'b0),
    .in_value (round_re),
    .out_value(sat_re),
    .clamped  (clamp[0])
  );

  mrs_range_fft_scale #(
    .IN_W (ROUND_W),
    .OUT_W(DATA_W)
  ) u_sat_im (
    .shift    (1'b0),
    .in_value (round_im),
    .out_value(sat_im),
    .clamped  (clamp[1])
  );

  always_ff @(posedge clk) begin
    if (en) begin
      out_re   <= sat_re;
      out_im   <= sat_im;
      out_flag <= flag_pipe[LATENCY-2] | clamp[0] | clamp[1];
    end
  end

  // Carry the saturation flag alongside the product
  always_ff @(posedge clk) begin
    if (en) begin
      flag_pipe <= {flag_pipe[LATENCY-3:0], in_flag};
    end
  end

endmodule
