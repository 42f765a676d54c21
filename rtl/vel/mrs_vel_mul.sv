// Pipelined signed multiplier of velocity disambiguation

module mrs_vel_mul #(
  parameter  int unsigned A_W     = 17,
  parameter  int unsigned B_W     = 12,
  localparam int unsigned P_W     = A_W + B_W,
  localparam int unsigned SLICE_W = 4,
  localparam int unsigned SLICES  = (B_W + SLICE_W - 1) / SLICE_W,
  localparam int unsigned PART_W  = A_W + SLICE_W + 1
) (
  input  logic                  clk,
  input  logic signed [A_W-1:0] a,
  input  logic signed [B_W-1:0] b,
  output logic signed [P_W-1:0] p
);

  // Slices of b, the top one signed and the others taken as positive
  logic signed [SLICES*SLICE_W-1:0] b_wide;
  logic signed [         SLICE_W:0] slice  [SLICES];
  logic signed [        PART_W-1:0] part_q [SLICES];

  assign b_wide = (SLICES * SLICE_W)'(b);

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    if (s == SLICES - 1) begin : g_top
      assign slice[s] = (SLICE_W + 1)'($signed(b_wide[s*SLICE_W+:SLICE_W]));
    end else begin : g_low
      assign slice[s] = {1'b0, b_wide[s*SLICE_W+:SLICE_W]};
    end
  end

  // Form one product per slice
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLICES; s++) begin
      part_q[s] <= PART_W'(a) * PART_W'(slice[s]);
    end
  end

  // Sum the shifted products
  always_ff @(posedge clk) begin
    logic signed [P_W-1:0] sum;
    sum = '0;
    for (int s = 0; s < SLICES; s++) begin
      sum = sum + (P_W'(part_q[s]) <<< (s * SLICE_W));
    end
    p <= sum;
  end

endmodule
