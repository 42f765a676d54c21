// Radix-2 delay-feedback FFT stage

module mrs_bf_sdf_stage
  import mrs_pkg::*;
#(
  parameter int unsigned POINTS = N_AZ,
  parameter int unsigned STAGE = 0,
  parameter int unsigned DATA_W = 17,
  localparam int unsigned POS_W = $clog2(POINTS),
  localparam int unsigned SPAN = POINTS >> (STAGE + 1),
  localparam int unsigned SPAN_W = (SPAN > 1) ? $clog2(SPAN) : 1,
  localparam int unsigned BUTTERFLY_BIT = POS_W - 1 - STAGE,
  localparam int unsigned TW_INDEX_W = 5,
  localparam int unsigned TW_W = 16,
  localparam int unsigned TW_FRAC = 14,
  localparam int unsigned STRIDE = (N_AZ / POINTS) << STAGE,
  localparam bit MULTIPLY = (SPAN > 2),
  localparam int unsigned PROD_W = DATA_W + TW_W + 1,
  localparam int unsigned LINE_W = 2 * DATA_W,
  localparam int unsigned TAIL = MULTIPLY ? 4 : 1,
  localparam logic signed [DATA_W:0] HALF = 1
) (
  input  logic                     clk,
  input  logic                     rst_n,
  input  logic                     in_valid,
  input  logic        [ POS_W-1:0] in_pos,
  input  logic signed [DATA_W-1:0] in_i,
  input  logic signed [DATA_W-1:0] in_q,
  output logic                     out_valid,
  output logic        [ POS_W-1:0] out_pos,
  output logic signed [DATA_W-1:0] out_i,
  output logic signed [DATA_W-1:0] out_q
);

  logic                         butterfly;
  logic        [    LINE_W-1:0] line_in;
  logic        [    LINE_W-1:0] line_out;
  logic                         line_valid;
  logic signed [    DATA_W-1:0] held_i;
  logic signed [    DATA_W-1:0] held_q;
  logic signed [    DATA_W-1:0] sum_i;
  logic signed [    DATA_W-1:0] sum_q;
  logic signed [    DATA_W-1:0] diff_i;
  logic signed [    DATA_W-1:0] diff_q;
  logic        [TW_INDEX_W-1:0] tw_index;

  logic                         mux_valid_q;
  logic        [     POS_W-1:0] mux_pos_q;
  logic signed [    DATA_W-1:0] mux_i_q;
  logic signed [    DATA_W-1:0] mux_q_q;
  logic        [TW_INDEX_W-1:0] tw_index_q;

  logic        [      TAIL-1:0] tail_valid_q;
  logic        [     POS_W-1:0] tail_pos_q   [TAIL];

  // Second half of each block of 2 * SPAN meets the first half here
  assign butterfly = in_pos[BUTTERFLY_BIT];

  // Delay line of SPAN samples
  if (SPAN == 1) begin : g_line_reg
    logic [LINE_W-1:0] line_q;
    logic              valid_q;

    always_ff @(posedge clk) begin
      line_q <= line_in;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= in_valid;
      end
    end

    assign line_out   = line_q;
    assign line_valid = valid_q;
  end else begin : g_line_ram
    logic [SPAN_W-1:0] wptr_q;
    logic [  SPAN-1:0] valid_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wptr_q  <= '0;
        valid_q <= '0;
      end else begin
        wptr_q  <= wptr_q + 1'b1;
        valid_q <= {valid_q[SPAN-2:0], in_valid};
      end
    end

    // Read one ahead of the write pointer to get the sample of SPAN cycles ago
    mrs_ram_1r1w #(
      .DEPTH(SPAN),
      .WIDTH(LINE_W)
    ) u_line (
      .clk  (clk),
      .we   (1'b1),
      .waddr(wptr_q),
      .wdata(line_in),
      .re   (1'b1),
      .raddr(wptr_q + 1'b1),
      .rdata(line_out)
    );

    assign line_valid = valid_q[SPAN-1];
  end

  assign held_i = line_out[DATA_W-1:0];
  assign held_q = line_out[LINE_W-1:DATA_W];

  // Halved sum and difference, rounding half up
  assign sum_i = DATA_W'(((DATA_W + 1)'(held_i) + (DATA_W + 1)'(in_i) + HALF) >>> 1);
  assign sum_q = DATA_W'(((DATA_W + 1)'(held_q) + (DATA_W + 1)'(in_q) + HALF) >>> 1);
  assign diff_i = DATA_W'(((DATA_W + 1)'(held_i) - (DATA_W + 1)'(in_i) + HALF) >>> 1);
  assign diff_q = DATA_W'(((DATA_W + 1)'(held_q) - (DATA_W + 1)'(in_q) + HALF) >>> 1);

  // Store the difference or the first-half sample
  assign line_in = butterfly ? {diff_q, diff_i} : {in_q, in_i};

  // Twiddle of the output, zero for sums
  assign tw_index = butterfly ? '0 : TW_INDEX_W'(STRIDE * int'(in_pos[SPAN_W-1:0]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mux_valid_q <= 1'b0;
      mux_pos_q   <= '0;
    end else begin
      mux_valid_q <= line_valid;
      mux_pos_q   <= in_pos - POS_W'(SPAN);
    end
  end

  always_ff @(posedge clk) begin
    mux_i_q    <= butterfly ? sum_i : held_i;
    mux_q_q    <= butterfly ? sum_q : held_q;
    tw_index_q <= (SPAN == 1) ? '0 : tw_index;
  end

  // Carry the label through the twiddle step
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_valid_q <= '0;
      for (int i = 0; i < TAIL; i++) begin
        tail_pos_q[i] <= '0;
      end
    end else begin
      tail_valid_q[0] <= mux_valid_q;
      tail_pos_q[0]   <= mux_pos_q;
      for (int i = 1; i < TAIL; i++) begin
        tail_valid_q[i] <= tail_valid_q[i-1];
        tail_pos_q[i]   <= tail_pos_q[i-1];
      end
    end
  end

  assign out_valid = tail_valid_q[TAIL-1];
  assign out_pos   = tail_pos_q[TAIL-1];

  // Twiddle multiply
  if (MULTIPLY) begin : g_multiply
    logic signed [  TW_W-1:0] w_i;
    logic signed [  TW_W-1:0] w_q;
    logic signed [PROD_W-1:0] prod_i;
    logic signed [PROD_W-1:0] prod_q;
    logic signed [DATA_W-1:0] round_i_q;
    logic signed [DATA_W-1:0] round_q_q;

    mrs_bf_twiddle u_twiddle (
      .index(tw_index_q),
      .w_i  (w_i),
      .w_q  (w_q)
    );

    mrs_cmul #(
      .A_W(DATA_W),
      .B_W(TW_W)
    ) u_cmul (
      .clk (clk),
      .en  (1'b1),
      .a_re(mux_i_q),
      .a_im(mux_q_q),
      .b_re(w_i),
      .b_im(w_q),
      .p_re(prod_i),
      .p_im(prod_q)
    );

    // Round by 2^14: the carry of the half-LSB add is bit 13 of the product
    always_ff @(posedge clk) begin
      round_i_q <= DATA_W'(prod_i >>> TW_FRAC) + DATA_W'($signed({1'b0, prod_i[TW_FRAC-1]}));
      round_q_q <= DATA_W'(prod_q >>> TW_FRAC) + DATA_W'($signed({1'b0, prod_q[TW_FRAC-1]}));
    end

    assign out_i = round_i_q;
    assign out_q = round_q_q;
  end else begin : g_rotate
    logic signed [DATA_W-1:0] rot_i_q;
    logic signed [DATA_W-1:0] rot_q_q;

    // The only twiddles here are 1 and -j, which the table gives exactly
    always_ff @(posedge clk) begin
      if (tw_index_q == '0) begin
        rot_i_q <= mux_i_q;
        rot_q_q <= mux_q_q;
      end else begin
        rot_i_q <= mux_q_q;
        rot_q_q <= -mux_i_q;
      end
    end

    assign out_i = rot_i_q;
    assign out_q = rot_q_q;
  end

endmodule
