// Pipelined complex multiplier

module mrs_cmul #(
  parameter int unsigned A_W = 16,
  parameter int unsigned B_W = 16,
  localparam int unsigned P_W = A_W + B_W + 1
) (
  input  logic                  clk,
  input  logic                  en,
  input  logic signed [A_W-1:0] a_re,
  input  logic signed [A_W-1:0] a_im,
  input  logic signed [B_W-1:0] b_re,
  input  logic signed [B_W-1:0] b_im,
  output logic signed [P_W-1:0] p_re,
  output logic signed [P_W-1:0] p_im
);

  // Three stages: operand registers, partial products, sums. The caller keeps
  // its own valid pipeline of the same depth.
  logic signed [A_W-1:0]       a_re_q;
  logic signed [A_W-1:0]       a_im_q;
  logic signed [B_W-1:0]       b_re_q;
  logic signed [B_W-1:0]       b_im_q;
  logic signed [A_W+B_W-1:0]   rr_q;
  logic signed [A_W+B_W-1:0]   ii_q;
  logic signed [A_W+B_W-1:0]   ri_q;
  logic signed [A_W+B_W-1:0]   ir_q;

  // Register operands
  always_ff @(posedge clk) begin
    if (en) begin
      a_re_q <= a_re;
      a_im_q <= a_im;
      b_re_q <= b_re;
      b_im_q <= b_im;
    end
  end

  // Form partial products
  always_ff @(posedge clk) begin
    if (en) begin
      rr_q <= a_re_q * b_re_q;
      ii_q <= a_im_q * b_im_q;
      ri_q <= a_re_q * b_im_q;
      ir_q <= a_im_q * b_re_q;
    end
  end

  // Sum partial products
  always_ff @(posedge clk) begin
    if (en) begin
      p_re <= P_W'(rr_q) - P_W'(ii_q);
      p_im <= P_W'(ri_q) + P_W'(ir_q);
    end
  end

endmodule
