// Log2 with four fraction bits

module mrs_log2 #(
  parameter int unsigned IN_W = 32,
  localparam int unsigned POS_W = $clog2(IN_W),
  localparam int unsigned FRAC_IDX_W = 5,
  localparam int unsigned LOG_FRAC_W = 4,
  localparam int unsigned LOG_W = POS_W + LOG_FRAC_W + 1,
  localparam int unsigned PAD_W = 2 ** POS_W + FRAC_IDX_W,
  localparam int unsigned PAD_POS_W = $clog2(PAD_W)
) (
  input  logic [ IN_W-1:0] value,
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

  logic [     POS_W-1:0] position;
  logic [     PAD_W-1:0] padded;
  logic [FRAC_IDX_W-1:0] fraction;

  // Find the leading one
  always_comb begin
    position = '0;
    for (int i = 0; i < IN_W; i++) begin
      if (value[i]) begin
        position = POS_W'(i);
      end
    end
  end

  // Take the five bits below it, with zeros below bit 0. Zeros above the value
  // keep the read in range for positions that never occur.
  assign padded = PAD_W'({value, FRAC_IDX_W'(0)});
  assign fraction = padded[PAD_POS_W'(position)+:FRAC_IDX_W];

  assign log2 = (value == '0) ? '0 : {1'b0, position, LOG_FRAC_W'(0)} + LOG_W'(FRACTION[fraction]);

endmodule
