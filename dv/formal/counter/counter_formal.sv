// Event counter proof harness

module counter_formal #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned LOW_W = 16
) (
  input logic clk,
  input logic reset,
  input logic first,
  input logic second
);

  logic             init_q = 1'b1;
  logic             rst_n;
  logic [WIDTH-1:0] value;
  logic [WIDTH-1:0] model_q;

  // Reset in the first cycle, and later whenever the solver asks
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q && !reset;

  mrs_ctrl_counter #(
    .WIDTH(WIDTH),
    .LOW_W(LOW_W)
  ) u_counter (
    .clk   (clk),
    .rst_n (rst_n),
    .first (first),
    .second(second),
    .value (value)
  );

  // Count the events as one word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_q <= '0;
    end else begin
      model_q <= model_q + WIDTH'(first) + WIDTH'(second);
    end
  end

  // The two halves always read as the word, wrapping at the top
  always @(posedge clk) begin
    if (rst_n) begin
      a_value : assert (value == model_q);
    end
  end

  // Invariants for the induction step
  always @(posedge clk) begin
    if (rst_n) begin
      a_low_max : assert (u_counter.low_max_q == (&value[LOW_W-1:0]));
      a_low_near : assert (u_counter.low_near_q == (&value[LOW_W-1:1]));
    end
  end

endmodule
