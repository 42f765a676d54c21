// Range FFT rounding shift and saturation

module mrs_range_fft_scale #(
  parameter int unsigned IN_W  = 25,
  parameter int unsigned OUT_W = 24
) (
  input  logic                    shift,
  input  logic signed [ IN_W-1:0] in_value,
  output logic signed [OUT_W-1:0] out_value,
  output logic                    clamped
);

  localparam logic signed [IN_W-1:0] MAX_VALUE = IN_W'((2 ** (OUT_W - 1)) - 1);
  localparam logic signed [IN_W-1:0] MIN_VALUE = -IN_W'(2 ** (OUT_W - 1));

  logic signed [IN_W-1:0] rounded;

  // Halve when asked; the caller has already added the rounding half
  assign rounded = shift ? (in_value >>> 1) : in_value;

  // Clamp to the output range
  always_comb begin
    if (rounded > MAX_VALUE) begin
      out_value = MAX_VALUE[OUT_W-1:0];
      clamped   = 1'b1;
    end else if (rounded < MIN_VALUE) begin
      out_value = MIN_VALUE[OUT_W-1:0];
      clamped   = 1'b1;
    end else begin
      out_value = rounded[OUT_W-1:0];
      clamped   = 1'b0;
    end
  end

endmodule
