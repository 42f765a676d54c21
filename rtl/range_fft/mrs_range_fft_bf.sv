// Range FFT butterfly stage

module mrs_range_fft_bf #(
  parameter int unsigned STAGE = 0,
  parameter int unsigned DATA_W = 24,
  parameter logic [7:0] POS_RESET = '0
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     en,
  input  logic                     shift,
  input  logic signed [DATA_W-1:0] in_re,
  input  logic signed [DATA_W-1:0] in_im,
  input  logic                     in_flag,
  output logic signed [DATA_W-1:0] out_re,
  output logic signed [DATA_W-1:0] out_im,
  output logic                     out_flag
);

  // The first sample of each pair is stored with the rounding half already
  // added, so that a single adder forms a + b + 1 and a - b + 1. Stored values
  // carry one extra bit for that reason.
  localparam int unsigned DELAY = 128 >> STAGE;
  localparam int unsigned PHASE_BIT = 7 - STAGE;
  localparam int unsigned HALF_BIT = 8 - STAGE;
  localparam bit ROTATE = (STAGE % 2) == 1;
  localparam int unsigned HELD_W = DATA_W + 1;
  localparam int unsigned SUM_W = DATA_W + 2;
  localparam int unsigned WORD_W = 2 * HELD_W + 1;

  typedef struct packed {
    logic signed [HELD_W-1:0] re;
    logic signed [HELD_W-1:0] im;
    logic                     flag;
  } word_t;

  logic        [       7:0] position;
  logic                     phase;
  logic                     rotate_b;
  word_t                    delay_in;
  word_t                    delay_out;
  logic        [WORD_W-1:0] delay_out_bits;
  logic signed [ SUM_W-1:0] sum_re;
  logic signed [ SUM_W-1:0] sum_im;
  logic signed [ SUM_W-1:0] diff_re;
  logic signed [ SUM_W-1:0] diff_im;
  logic signed [DATA_W-1:0] scaled         [4];
  logic        [       3:0] clamp;
  logic                     sum_flag;
  logic                     diff_flag;
  logic        [       1:0] unused_high;

  // Block position of the input
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      position <= POS_RESET;
    end else if (en) begin
      position <= position + 1'b1;
    end
  end

  assign phase = position[PHASE_BIT];

  if (ROTATE) begin : g_rotate
    assign rotate_b = position[HALF_BIT];
  end else begin : g_plain
    assign rotate_b = 1'b0;
  end

  // Form a + b and a - b at full width; the second butterfly of a pair takes
  // -j * b in the upper half of its block, folded into the sum so that it
  // cannot overflow
  assign delay_out = word_t'(delay_out_bits);

  always_comb begin
    if (rotate_b) begin
      sum_re  = SUM_W'(delay_out.re) + SUM_W'(in_im);
      sum_im  = SUM_W'(delay_out.im) - SUM_W'(in_re);
      diff_re = SUM_W'(delay_out.re) - SUM_W'(in_im);
      diff_im = SUM_W'(delay_out.im) + SUM_W'(in_re);
    end else begin
      sum_re  = SUM_W'(delay_out.re) + SUM_W'(in_re);
      sum_im  = SUM_W'(delay_out.im) + SUM_W'(in_im);
      diff_re = SUM_W'(delay_out.re) - SUM_W'(in_re);
      diff_im = SUM_W'(delay_out.im) - SUM_W'(in_im);
    end
  end

  // Halve if asked and saturate each component
  mrs_range_fft_scale #(
    .IN_W (SUM_W),
    .OUT_W(DATA_W)
  ) u_scale_sum_re (
    .shift    (shift),
    .in_value (sum_re),
    .out_value(scaled[0]),
    .clamped  (clamp[0])
  );

  mrs_range_fft_scale #(
    .IN_W (SUM_W),
    .OUT_W(DATA_W)
  ) u_scale_sum_im (
    .shift    (shift),
    .in_value (sum_im),
    .out_value(scaled[1]),
    .clamped  (clamp[1])
  );

  mrs_range_fft_scale #(
    .IN_W (SUM_W),
    .OUT_W(DATA_W)
  ) u_scale_diff_re (
    .shift    (shift),
    .in_value (diff_re),
    .out_value(scaled[2]),
    .clamped  (clamp[2])
  );

  mrs_range_fft_scale #(
    .IN_W (SUM_W),
    .OUT_W(DATA_W)
  ) u_scale_diff_im (
    .shift    (shift),
    .in_value (diff_im),
    .out_value(scaled[3]),
    .clamped  (clamp[3])
  );

  assign sum_flag  = delay_out.flag | in_flag | clamp[0] | clamp[1];
  assign diff_flag = delay_out.flag | in_flag | clamp[2] | clamp[3];

  // Fill the delay in the first half of each period, then send sums out and
  // keep differences for the next first half
  always_comb begin
    if (phase) begin
      delay_in.re   = HELD_W'(scaled[2]);
      delay_in.im   = HELD_W'(scaled[3]);
      delay_in.flag = diff_flag;
    end else begin
      delay_in.re   = HELD_W'(in_re) + HELD_W'(shift);
      delay_in.im   = HELD_W'(in_im) + HELD_W'(shift);
      delay_in.flag = in_flag;
    end
  end

  mrs_range_fft_delay #(
    .DEPTH(DELAY),
    .WIDTH(WORD_W)
  ) u_delay (
    .clk     (clk),
    .rst_n   (rst_n),
    .en      (en),
    .in_data (delay_in),
    .out_data(delay_out_bits)
  );

  // Output register; a difference read back from the delay always fits
  always_ff @(posedge clk) begin
    if (en) begin
      if (phase) begin
        out_re   <= scaled[0];
        out_im   <= scaled[1];
        out_flag <= sum_flag;
      end else begin
        out_re   <= delay_out.re[DATA_W-1:0];
        out_im   <= delay_out.im[DATA_W-1:0];
        out_flag <= delay_out.flag;
      end
    end
  end

  assign unused_high = {delay_out.re[HELD_W-1], delay_out.im[HELD_W-1]};

endmodule
