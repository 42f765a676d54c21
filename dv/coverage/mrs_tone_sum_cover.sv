// Injected tone sum cover points

module mrs_tone_sum_cover #(
  parameter int unsigned WIDE_W = 19
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     out_valid,
  input logic signed [WIDE_W-1:0] wide [4]
);

  localparam logic signed [WIDE_W-1:0] MAX_VALUE = WIDE_W'(32767);
  localparam logic signed [WIDE_W-1:0] MIN_VALUE = -WIDE_W'(32768);

  logic high;
  logic low;

  // Note components of the sum beyond 16 bits
  always_comb begin
    high = 1'b0;
    low  = 1'b0;
    for (int k = 0; k < 4; k++) begin
      high |= wide[k] > MAX_VALUE;
      low  |= wide[k] < MIN_VALUE;
    end
  end

  // Saturation of the sum at both rails
  tone_sum_high: cover property (@(posedge clk) disable iff (!rst_n) out_valid && high);

  tone_sum_low: cover property (@(posedge clk) disable iff (!rst_n) out_valid && low);

endmodule
