// Fixed-angle CORDIC rotator

module mrs_dml_cordic
  import mrs_dml_pkg::*;
(
  input  logic                       clk,
  input  logic signed [  NORM_W-1:0] x_i,
  input  logic signed [  NORM_W-1:0] x_q,
  input  logic        [         1:0] quad,
  input  logic        [ N_MICRO-1:0] dir,
  output logic signed [CORDIC_W-1:0] out_i,
  output logic signed [CORDIC_W-1:0] out_q
);

  // Stage 0 is the quadrant step; stage i + 1 applies micro-rotation i with
  // the direction bit that arrives in its own cycle.
  logic signed [CORDIC_W-1:0] a_q  [N_MICRO+1];
  logic signed [CORDIC_W-1:0] b_q  [N_MICRO+1];
  logic signed [CORDIC_W-1:0] x_i4;
  logic signed [CORDIC_W-1:0] x_q4;

  assign x_i4 = CORDIC_W'(x_i) <<< GUARD;
  assign x_q4 = CORDIC_W'(x_q) <<< GUARD;

  // Rotate by a multiple of 90 degrees
  always_ff @(posedge clk) begin
    unique case (quad)
      2'd0: begin
        a_q[0] <= x_i4;
        b_q[0] <= x_q4;
      end
      2'd1: begin
        a_q[0] <= x_q4;
        b_q[0] <= -x_i4;
      end
      2'd2: begin
        a_q[0] <= -x_i4;
        b_q[0] <= -x_q4;
      end
      default: begin
        a_q[0] <= -x_q4;
        b_q[0] <= x_i4;
      end
    endcase
  end

  // Micro-rotations by atan(2^-i)
  for (genvar i = 0; i < N_MICRO; i++) begin : g_micro
    always_ff @(posedge clk) begin
      if (dir[i]) begin
        a_q[i+1] <= a_q[i] - (b_q[i] >>> i);
        b_q[i+1] <= b_q[i] + (a_q[i] >>> i);
      end else begin
        a_q[i+1] <= a_q[i] + (b_q[i] >>> i);
        b_q[i+1] <= b_q[i] - (a_q[i] >>> i);
      end
    end
  end

  assign out_i = a_q[N_MICRO];
  assign out_q = b_q[N_MICRO];

endmodule
