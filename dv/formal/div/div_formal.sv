// Divider proof harness

module div_formal #(
  parameter int unsigned N_W = 8,
  parameter int unsigned D_W = 4,
  parameter int unsigned Q_W = 4,
  localparam int unsigned TAG_W = 2,
  localparam int unsigned LATENCY = Q_W + 1
) (
  input logic             clk,
  input logic             reset,
  input logic             in_valid,
  input logic [  N_W-1:0] numerator,
  input logic [  D_W-1:0] denominator,
  input logic [TAG_W-1:0] in_tag
);

  logic             init_q = 1'b1;
  logic             rst_n;
  logic             out_valid;
  logic [  Q_W-1:0] quotient;
  logic [TAG_W-1:0] out_tag;
  logic             in_range;
  logic [  Q_W-1:0] expected;
  logic             ref_valid_q[LATENCY];
  logic             ref_check_q[LATENCY];
  logic [  Q_W-1:0] ref_quotient_q[LATENCY];
  logic [TAG_W-1:0] ref_tag_q[LATENCY];

  // Reset in the first cycle, and later whenever the solver asks
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q && !reset;

  mrs_div #(
    .N_W  (N_W),
    .D_W  (D_W),
    .Q_W  (Q_W),
    .TAG_W(TAG_W)
  ) u_div (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .numerator  (numerator),
    .denominator(denominator),
    .in_tag     (in_tag),
    .out_valid  (out_valid),
    .quotient   (quotient),
    .out_tag    (out_tag)
  );

  // Reference quotient, exact below 2^Q_W and all ones for a zero denominator
  assign in_range = (denominator == '0)
                 || ((32'(numerator) >> Q_W) < 32'(denominator));
  assign expected = (denominator == '0) ? '1 : Q_W'(32'(numerator) / 32'(denominator));

  // Carry the reference beside the pipeline
  always_ff @(posedge clk) begin
    for (int i = 0; i < LATENCY; i++) begin
      if (!rst_n) begin
        ref_valid_q[i] <= 1'b0;
      end else begin
        ref_valid_q[i] <= (i == 0) ? in_valid : ref_valid_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    ref_check_q[0]    <= in_range;
    ref_quotient_q[0] <= expected;
    ref_tag_q[0]      <= in_tag;
    for (int i = 1; i < LATENCY; i++) begin
      ref_check_q[i]    <= ref_check_q[i-1];
      ref_quotient_q[i] <= ref_quotient_q[i-1];
      ref_tag_q[i]      <= ref_tag_q[i-1];
    end
  end

  // Every result comes after the fixed latency, with its tag and the exact quotient
  always @(posedge clk) begin
    if (rst_n) begin
      a_latency : assert (out_valid == ref_valid_q[LATENCY-1]);
      a_tag : assert (!out_valid || (out_tag == ref_tag_q[LATENCY-1]));
      a_quotient : assert (!out_valid || !ref_check_q[LATENCY-1]
                           || (quotient == ref_quotient_q[LATENCY-1]));
    end
  end

endmodule
