// DDM output rounding

module mrs_snap_ddm_round
  import mrs_pkg::*;
#(
  localparam int unsigned SHIFT_W = DDM_EXP_W,
  localparam int unsigned SIGN_SHIFT = SAMPLE_W - 1
) (
  input  logic signed [SAMPLE_W-1:0] mantissa,
  input  logic        [ SHIFT_W-1:0] shift,
  output logic signed [SAMPLE_W-1:0] value
);

  logic        [ SHIFT_W-1:0] early;
  logic signed [SAMPLE_W-1:0] part;
  logic signed [  SAMPLE_W:0] half_up;

  // Shift by one bit less, then add the half LSB and drop it. Past 15 bits
  // only the sign is left, which rounds to zero.
  assign early   = (shift > SHIFT_W'(SIGN_SHIFT)) ? SHIFT_W'(SIGN_SHIFT) : shift - 1'b1;
  assign part    = mantissa >>> early;
  assign half_up = (SAMPLE_W + 1)'(part) + (SAMPLE_W + 1)'(1);

  assign value = (shift == '0) ? mantissa : SAMPLE_W'(half_up >>> 1);

endmodule
