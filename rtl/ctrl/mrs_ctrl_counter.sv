// Event counter in two halves

module mrs_ctrl_counter #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned LOW_W = 16
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             first,
  input  logic             second,
  output logic [WIDTH-1:0] value
);

  localparam int unsigned HIGH_W = WIDTH - LOW_W;
  localparam int unsigned STEP_W = 2;

  logic [ LOW_W-1:0] low_q;
  logic [HIGH_W-1:0] high_q;
  logic              low_max_q;
  logic              low_near_q;
  logic [STEP_W-1:0] step;
  logic [ LOW_W-1:0] low_next;
  logic              carry;

  // Add one for each event of the cycle
  assign step     = STEP_W'(first) + STEP_W'(second);
  assign low_next = low_q + LOW_W'(step);

  // Take the carry into the high half from flags that hold the state of the
  // low half. The events come late from other units, and would otherwise run
  // through the carry chain of the whole word.
  assign carry    = step[1] ? low_near_q : (step[0] && low_max_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q      <= '0;
      high_q     <= '0;
      low_max_q  <= 1'b0;
      low_near_q <= 1'b0;
    end else begin
      low_q      <= low_next;
      low_max_q  <= &low_next;
      low_near_q <= &low_next[LOW_W-1:1];
      if (carry) begin
        high_q <= high_q + 1'b1;
      end
    end
  end

  assign value = {high_q, low_q};

endmodule
