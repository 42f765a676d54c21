// Split accumulator with a registered carry

module mrs_snap_ddm_acc #(
  parameter  int unsigned WIDTH   = 37,
  parameter  int unsigned LOW_W   = 19,
  localparam int unsigned HIGH_W  = WIDTH - LOW_W,
  localparam int unsigned CARRY_W = 2
) (
  input  logic             clk,
  input  logic             en,
  input  logic             clear,
  input  logic [WIDTH-1:0] x,
  input  logic [WIDTH-1:0] y,
  input  logic [WIDTH-1:0] z,
  input  logic             carry_in,
  output logic [WIDTH-1:0] value
);

  // The sum is high_q * 2^LOW_W + low_q + carry_q * 2^LOW_W. The carry out of
  // the low half is added into the high half one cycle later, so that no add
  // spans the whole width.
  logic [  LOW_W-1:0] low_q;
  logic [ HIGH_W-1:0] high_q;
  logic [CARRY_W-1:0] carry_q;
  logic [  LOW_W-1:0] low_base;
  logic [ HIGH_W-1:0] high_base;
  logic [  LOW_W+1:0] low_sum;

  // Start from zero on clear
  assign low_base = clear ? '0 : low_q;
  assign high_base = clear ? '0 : high_q + HIGH_W'(carry_q);

  // Add the three terms to each half
  assign low_sum = (LOW_W + 2)'(low_base) + (LOW_W + 2)'(x[LOW_W-1:0]) + (LOW_W + 2)'(y[LOW_W-1:0])
                 + (LOW_W + 2)'(z[LOW_W-1:0]) + (LOW_W + 2)'(carry_in);

  always_ff @(posedge clk) begin
    if (en) begin
      low_q   <= low_sum[LOW_W-1:0];
      carry_q <= low_sum[LOW_W+1:LOW_W];
      high_q  <= high_base + x[WIDTH-1:LOW_W] + y[WIDTH-1:LOW_W] + z[WIDTH-1:LOW_W];
    end
  end

  // Resolve the pending carry
  assign value = {high_q + HIGH_W'(carry_q), low_q};

endmodule
