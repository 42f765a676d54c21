// Fixed-angle CORDIC rotator

module mrs_dml_cordic
  import mrs_dml_pkg::*;
(
  input  logic                                      clk,
  input  logic signed [    NORM_W-1:0]              x_i,
  input  logic signed [    NORM_W-1:0]              x_q,
  input  logic        [DIR_COPIES-1:0][        1:0] quad,
  input  logic        [DIR_COPIES-1:0][N_MICRO-1:0] dir,
  output logic signed [  CORDIC_W-1:0]              out_i,
  output logic signed [  CORDIC_W-1:0]              out_q
);

  // Stage 0 is the quadrant step; stage i + 1 applies micro-rotation i with
  // the direction bit that arrives in its own cycle. Copy RAIL_A of the
  // direction steers the A rail and copy RAIL_B the B rail.
  localparam int unsigned RAIL_A = 0;
  localparam int unsigned RAIL_B = 1;

  logic signed [CORDIC_W-1:0] a_q  [N_MICRO+1];
  logic signed [CORDIC_W-1:0] b_q  [N_MICRO+1];
  logic signed [CORDIC_W-1:0] x_i4;
  logic signed [CORDIC_W-1:0] x_q4;

  assign x_i4 = CORDIC_W'(x_i) <<< GUARD;
  assign x_q4 = CORDIC_W'(x_q) <<< GUARD;

  // Rotate by a multiple of 90 degrees
  always_ff @(posedge clk) begin
    unique case (quad[RAIL_A])
      2'd0:    a_q[0] <= x_i4;
      2'd1:    a_q[0] <= x_q4;
      2'd2:    a_q[0] <= -x_i4;
      default: a_q[0] <= -x_q4;
    endcase
  end

  always_ff @(posedge clk) begin
    unique case (quad[RAIL_B])
      2'd0:    b_q[0] <= x_q4;
      2'd1:    b_q[0] <= -x_i4;
      2'd2:    b_q[0] <= -x_q4;
      default: b_q[0] <= x_i4;
    endcase
  end

  // Micro-rotations by atan(2^-i)
  for (genvar i = 0; i < N_MICRO; i++) begin : g_micro
    always_ff @(posedge clk) begin
      if (dir[RAIL_A][i]) begin
        a_q[i+1] <= a_q[i] - (b_q[i] >>> i);
      end else begin
        a_q[i+1] <= a_q[i] + (b_q[i] >>> i);
      end
    end

    always_ff @(posedge clk) begin
      if (dir[RAIL_B][i]) begin
        b_q[i+1] <= b_q[i] + (a_q[i] >>> i);
      end else begin
        b_q[i+1] <= b_q[i] - (a_q[i] >>> i);
      end
    end
  end

  assign out_i = a_q[N_MICRO];
  assign out_q = b_q[N_MICRO];

endmodule
