// Ingest saturation

module mrs_ingest_sat #(
  parameter int unsigned IN_W  = 25,
  parameter int unsigned OUT_W = 16
) (
  input  logic signed [ IN_W-1:0] in_value,
  output logic signed [OUT_W-1:0] out_value
);

  localparam logic signed [IN_W-1:0] MAX_VALUE = IN_W'((2 ** (OUT_W - 1)) - 1);
  localparam logic signed [IN_W-1:0] MIN_VALUE = -IN_W'(2 ** (OUT_W - 1));

  // Clamp to the output range
  always_comb begin
    if (in_value > MAX_VALUE) begin
      out_value = MAX_VALUE[OUT_W-1:0];
    end else if (in_value < MIN_VALUE) begin
      out_value = MIN_VALUE[OUT_W-1:0];
    end else begin
      out_value = in_value[OUT_W-1:0];
    end
  end

endmodule
