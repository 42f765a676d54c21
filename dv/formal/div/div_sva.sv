// Divider harness properties for simulation

module div_sva #(
  parameter int unsigned Q_W = 4,
  parameter int unsigned TAG_W = 2
) (
  input logic             clk,
  input logic             rst_n,
  input logic             out_valid,
  input logic [  Q_W-1:0] quotient,
  input logic [TAG_W-1:0] out_tag,
  input logic             ref_valid,
  input logic             ref_check,
  input logic [  Q_W-1:0] ref_quotient,
  input logic [TAG_W-1:0] ref_tag
);

  // Results after the fixed latency, with their tag and the exact quotient
  a_latency : assert property (@(posedge clk) disable iff (!rst_n) out_valid == ref_valid);
  a_tag : assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_tag == ref_tag);
  a_quotient : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && ref_check |-> quotient == ref_quotient);

endmodule

bind div_formal div_sva #(
  .Q_W  (Q_W),
  .TAG_W(TAG_W)
) u_sva (
  .clk         (clk),
  .rst_n       (rst_n),
  .out_valid   (out_valid),
  .quotient    (quotient),
  .out_tag     (out_tag),
  .ref_valid   (ref_valid_q[LATENCY-1]),
  .ref_check   (ref_check_q[LATENCY-1]),
  .ref_quotient(ref_quotient_q[LATENCY-1]),
  .ref_tag     (ref_tag_q[LATENCY-1])
);
