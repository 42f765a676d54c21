// NCI entry decode

module mrs_cfar_decode
  import mrs_pkg::*;
#(
  localparam int unsigned SIGNIFICAND_W = NCI_MANT_W + 1,
  localparam int unsigned SHIFT_W       = NCI_EXP_W
) (
  input  logic [        NCI_W-1:0] entry,
  output logic [SIGNIFICAND_W-1:0] significand,
  output logic [      SHIFT_W-1:0] shift
);

  logic [ NCI_EXP_W-1:0] exponent;
  logic [NCI_MANT_W-1:0] mantissa;

  assign exponent = entry[NCI_W-1-:NCI_EXP_W];
  assign mantissa = entry[NCI_MANT_W-1:0];

  // Hidden one above the mantissa unless the exponent is zero
  always_comb begin
    if (exponent == '0) begin
      significand = {1'b0, mantissa};
      shift       = '0;
    end else begin
      significand = {1'b1, mantissa};
      shift       = exponent - 1'b1;
    end
  end

endmodule
