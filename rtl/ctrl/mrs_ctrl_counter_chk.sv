// Event counter checker

module mrs_ctrl_counter_chk #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned LOW_W = 16
) (
  input logic             clk,
  input logic             rst_n,
  input logic             first,
  input logic             second,
  input logic [WIDTH-1:0] value,
  input logic             low_max,
  input logic             low_near
);

  logic             known_q;
  logic [WIDTH-1:0] expected_q;

  // Expected count of the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_q <= 1'b0;
    end else begin
      known_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    expected_q <= value + WIDTH'(first) + WIDTH'(second);
  end

  // The count takes every event of the previous cycle, wrapping at the top
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) known_q |-> value == expected_q);

  // The carry flags follow the low half
  a_low_max :
  assert property (@(posedge clk) disable iff (!rst_n) low_max == (&value[LOW_W-1:0]));
  a_low_near :
  assert property (@(posedge clk) disable iff (!rst_n) low_near == (&value[LOW_W-1:1]));

endmodule
