// Log2 of an NCI entry with four fraction bits

module mrs_cfar_log2
  import mrs_pkg::*;
#(
  localparam int unsigned LOG_W = 10,
  localparam int unsigned FRAC_IDX_W = 5,
  localparam int unsigned POS_W = 6
) (
  input  logic [NCI_W-1:0] entry,
  output logic [LOG_W-1:0] log2
);

  // round(16 * log2(1 + f / 32))
  localparam logic [4:0] FRACTION[32] = '{
      5'd0,
      5'd1,
      5'd1,
      5'd2,
      5'd3,
      5'd3,
      5'd4,
      5'd5,
      5'd5,
      5'd6,
      5'd6,
      5'd7,
      5'd7,
      5'd8,
      5'd8,
      5'd9,
      5'd9,
      5'd10,
      5'd10,
      5'd11,
      5'd11,
      5'd12,
      5'd12,
      5'd13,
      5'd13,
      5'd13,
      5'd14,
      5'd14,
      5'd15,
      5'd15,
      5'd15,
      5'd16
  };

  logic [ NCI_EXP_W-1:0] exponent;
  logic [NCI_MANT_W-1:0] mantissa;
  logic [FRAC_IDX_W-1:0] small_fraction;
  logic [     POS_W-1:0] small_position;
  logic [     POS_W-1:0] position;
  logic [FRAC_IDX_W-1:0] fraction;

  assign exponent = entry[NCI_W-1-:NCI_EXP_W];
  assign mantissa = entry[NCI_MANT_W-1:0];

  // Leading one of a mantissa without hidden bit
  always_comb begin
    small_position = '0;
    for (int i = 0; i < NCI_MANT_W; i++) begin
      if (mantissa[i]) begin
        small_position = POS_W'(i);
      end
    end
  end

  // Integer part and the five bits below the leading one
  assign small_fraction = FRAC_IDX_W'((mantissa << (POS_W'(NCI_MANT_W - 1) - small_position))
                                      >> (NCI_MANT_W - 1 - FRAC_IDX_W));

  always_comb begin
    if (exponent != '0) begin
      position = POS_W'(exponent) + POS_W'(NCI_MANT_W - 1);
      fraction = mantissa[NCI_MANT_W-1-:FRAC_IDX_W];
    end else begin
      position = small_position;
      fraction = small_fraction;
    end
  end

  assign log2 = (entry == '0) ? '0 : {position, 4'b0} + LOG_W'(FRACTION[fraction]);

endmodule
