// Power of a scalar product

module mrs_dml_power
  import mrs_pkg::*;
  import mrs_dml_pkg::*;
(
  input  logic                        clk,
  input  mrs_dml_prod_t               r,
  output logic          [DML_P_W-1:0] p
);

  // POWER_LAT stages: four for the squares and two for their sum
  localparam int unsigned SQ_FULL_W = 2 * DML_R_W;

  logic signed [SQ_FULL_W-1:0] sq_i;
  logic signed [SQ_FULL_W-1:0] sq_q;

  // Square both parts
  mrs_dml_mul #(
    .A_W       (DML_R_W),
    .B_W       (DML_R_W),
    .SUM_STAGES(2)
  ) u_sq_i (
    .clk(clk),
    .a  (r.i),
    .b  (r.i),
    .p  (sq_i)
  );

  mrs_dml_mul #(
    .A_W       (DML_R_W),
    .B_W       (DML_R_W),
    .SUM_STAGES(2)
  ) u_sq_q (
    .clk(clk),
    .a  (r.q),
    .b  (r.q),
    .p  (sq_q)
  );

  // Sum the quarter squares; |r| stays below 2^16.3, so the sum fits
  logic [DML_P_W-1:0] quarter_i;
  logic [DML_P_W-1:0] quarter_q;

  assign quarter_i = DML_P_W'(sq_i >>> 2);
  assign quarter_q = DML_P_W'(sq_q >>> 2);

  mrs_dml_wadd #(
    .W   (DML_P_W),
    .LO_W(DML_P_W / 2)
  ) u_sum (
    .clk(clk),
    .a  (quarter_i),
    .b  (quarter_q),
    .s  (p)
  );

endmodule
