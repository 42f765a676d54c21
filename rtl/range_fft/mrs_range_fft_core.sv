// Range FFT datapath

module mrs_range_fft_core
  import mrs_pkg::*;
#(
  parameter int unsigned CNT_W = SAMP_IDX_W + 2,
  parameter logic [CNT_W-1:0] IN_CNT_RESET = '1,
  localparam int unsigned WINDOW_W = 16
) (
  input  logic                         clk,
  input  logic                         rst_n,
  input  logic                         en,
  input  mrs_cond_t                    in_sample,
  input  logic        [SAMP_IDX_W-1:0] in_index,
  input  logic                         table_set,
  input  logic        [           7:0] shift,
  input  logic                         table_we,
  input  logic                         table_write_set,
  input  logic        [SAMP_IDX_W-1:0] table_write_index,
  input  logic        [  WINDOW_W-1:0] table_write_data,
  output logic        [     CNT_W-1:0] out_cnt,
  output mrs_cplx16_t                  out_sample,
  output logic                         out_flag,
  output logic                         out_clamp
);

  // Internal values carry three guard bits above the 17-bit input and four
  // fraction bits
  localparam int unsigned DATA_W = 24;
  localparam int unsigned FRAC_BITS = 4;
  localparam int unsigned STAGES = 8;
  localparam int unsigned WINDOW_LAT = 3;
  localparam int unsigned TWIDDLE_LAT = 6;
  localparam int unsigned WIDE_W = DATA_W + 1;
  localparam int unsigned ROUND_W = WIDE_W - FRAC_BITS;
  localparam logic [7:0] POS_RESET = IN_CNT_RESET[7:0];

  // Latency from the input register to the input of each butterfly stage
  function automatic int unsigned stage_offset(input int unsigned stage);
    int unsigned offset;
    offset = WINDOW_LAT;
    for (int unsigned s = 0; s < stage; s++) begin
      offset += (128 >> s) + 1;
      if ((s % 2) == 1) begin
        offset += TWIDDLE_LAT;
      end
    end
    return offset;
  endfunction

  // The output register trails the input register by the window, every
  // butterfly with its delay and register, and the conversion register
  localparam int unsigned LATENCY = stage_offset(STAGES - 1) + (128 >> (STAGES - 1)) + 2;
  localparam logic [CNT_W-1:0] OUT_CNT_RESET = IN_CNT_RESET - CNT_W'(LATENCY);

  logic signed [  DATA_W-1:0] stage_re  [STAGES+1];
  logic signed [  DATA_W-1:0] stage_im  [STAGES+1];
  logic                       stage_flag[STAGES+1];
  logic signed [ ROUND_W-1:0] round_re;
  logic signed [ ROUND_W-1:0] round_im;
  logic signed [SAMPLE_W-1:0] sat_re;
  logic signed [SAMPLE_W-1:0] sat_im;
  logic        [         1:0] clamp;

  // Window
  mrs_range_fft_window #(
    .DATA_W(DATA_W)
  ) u_window (
    .clk              (clk),
    .en               (en),
    .in_sample        (in_sample),
    .in_index         (in_index),
    .table_set        (table_set),
    .table_we         (table_we),
    .table_write_set  (table_write_set),
    .table_write_index(table_write_index),
    .table_write_data (table_write_data),
    .out_re           (stage_re[0]),
    .out_im           (stage_im[0])
  );

  assign stage_flag[0] = 1'b0;

  // Butterfly stages, with a twiddle multiply after the second stage of the
  // first three pairs
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam logic [7:0] BF_POS = 8'(POS_RESET - 8'(stage_offset(s)));
    localparam logic [7:0] TW_POS = 8'(BF_POS - 8'((128 >> s) + 1));

    logic signed [DATA_W-1:0] bf_re;
    logic signed [DATA_W-1:0] bf_im;
    logic                     bf_flag;

    mrs_range_fft_bf #(
      .STAGE    (s),
      .DATA_W   (DATA_W),
      .POS_RESET(BF_POS)
    ) u_bf (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (en),
      .shift   (shift[s]),
      .in_re   (stage_re[s]),
      .in_im   (stage_im[s]),
      .in_flag (stage_flag[s]),
      .out_re  (bf_re),
      .out_im  (bf_im),
      .out_flag(bf_flag)
    );

    if ((s % 2 == 1) && (s < STAGES - 1)) begin : g_twiddle
      mrs_range_fft_twiddle #(
        .PAIR     (s / 2),
        .DATA_W   (DATA_W),
        .POS_RESET(TW_POS)
      ) u_twiddle (
        .clk     (clk),
        .rst_n   (rst_n),
        .en      (en),
        .in_re   (bf_re),
        .in_im   (bf_im),
        .in_flag (bf_flag),
        .out_re  (stage_re[s+1]),
        .out_im  (stage_im[s+1]),
        .out_flag(stage_flag[s+1])
      );
    end else begin : g_direct
      assign stage_re[s+1]   = bf_re;
      assign stage_im[s+1]   = bf_im;
      assign stage_flag[s+1] = bf_flag;
    end
  end

  // Convert to a cube sample
  assign round_re = ROUND_W'((WIDE_W'(stage_re[STAGES]) + WIDE_W'(2 ** (FRAC_BITS - 1))) >>> FRAC_BITS);
  assign round_im = ROUND_W'((WIDE_W'(stage_im[STAGES]) + WIDE_W'(2 ** (FRAC_BITS - 1))) >>> FRAC_BITS);

  mrs_range_fft_scale #(
    .IN_W (ROUND_W),
    .OUT_W(SAMPLE_W)
  ) u_sat_re (
    .shift    (1'b0),
    .in_value (round_re),
    .out_value(sat_re),
    .clamped  (clamp[0])
  );

  mrs_range_fft_scale #(
    .IN_W (ROUND_W),
    .OUT_W(SAMPLE_W)
  ) u_sat_im (
    .shift    (1'b0),
    .in_value (round_im),
    .out_value(sat_im),
    .clamped  (clamp[1])
  );

  // Count output positions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_cnt <= OUT_CNT_RESET;
    end else if (en) begin
      out_cnt <= out_cnt + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      out_sample.i <= sat_re;
      out_sample.q <= sat_im;
      out_flag     <= stage_flag[STAGES];
      out_clamp    <= clamp[0] | clamp[1];
    end
  end

endmodule
