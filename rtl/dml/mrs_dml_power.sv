// Power of a scalar product

module mrs_dml_power
  import mrs_pkg::*;
(
  input  logic                        clk,
  input  mrs_dml_prod_t               r,
  output logic          [DML_P_W-1:0] p
);

  localparam int unsigned SQ_FULL_W = 2 * DML_R_W;

  logic signed [SQ_FULL_W-1:0] sq_i;
  logic signed [SQ_FULL_W-1:0] sq_q;

  // Square both parts
  mrs_dml_mul #(
    .A_W(DML_R_W),
    .B_W(DML_R_W)
  ) u_sq_i (
    .clk(clk),
    .a  (r.i),
    .b  (r.i),
    .p  (sq_i)
  );

  mrs_dml_mul #(
    .A_W(DML_R_W),
    .B_W(DML_R_W)
  ) u_sq_q (
    .clk(clk),
    .a  (r.q),
    .b  (r.q),
    .p  (sq_q)
  );

  // Sum the quarter squares; |r| stays below 2^16.3, so the sum fits
  always_ff @(posedge clk) begin
    p <= DML_P_W'(sq_i >>> 2) + DML_P_W'(sq_q >>> 2);
  end

endmodule
