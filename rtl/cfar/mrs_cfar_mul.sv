// Pipelined 47 by 16 multiplier

module mrs_cfar_mul #(
  localparam int unsigned A_W = 47,
  localparam int unsigned B_W = 16,
  localparam int unsigned P_W = A_W + B_W,
  localparam int unsigned CHUNK_W = 16,
  localparam int unsigned SLICE_W = 4,
  localparam int unsigned CHUNKS = 3,
  localparam int unsigned SLICES = B_W / SLICE_W,
  localparam int unsigned PART_W = CHUNK_W + SLICE_W,
  localparam int unsigned ROW_W = CHUNK_W + B_W,
  localparam int unsigned HIGH_W = P_W - ROW_W
) (
  input  logic           clk,
  input  logic [A_W-1:0] a,
  input  logic [B_W-1:0] b,
  output logic [P_W-1:0] product
);

  logic [CHUNKS*CHUNK_W-1:0] a_q;
  logic [           B_W-1:0] b_q;
  logic [        PART_W-1:0] part_q   [CHUNKS] [SLICES];
  logic [         ROW_W-1:0] row_q    [CHUNKS];
  logic [           ROW_W:0] low_q;
  logic [       CHUNK_W-1:0] middle_q;
  logic [        HIGH_W-1:0] top_q;

  // Register the operands beside the array
  always_ff @(posedge clk) begin
    a_q <= (CHUNKS * CHUNK_W)'(a);
    b_q <= b;
  end

  // Chunk by slice products
  always_ff @(posedge clk) begin
    for (int i = 0; i < CHUNKS; i++) begin
      for (int j = 0; j < SLICES; j++) begin
        part_q[i][j] <= a_q[i*CHUNK_W+:CHUNK_W] * b_q[j*SLICE_W+:SLICE_W];
      end
    end
  end

  // Rows of chunk times b
  always_ff @(posedge clk) begin
    for (int i = 0; i < CHUNKS; i++) begin
      logic [ROW_W-1:0] row;
      row = '0;
      for (int j = 0; j < SLICES; j++) begin
        row = row + (ROW_W'(part_q[i][j]) << (j * SLICE_W));
      end
      row_q[i] <= row;
    end
  end

  // Low word with the carry kept
  always_ff @(posedge clk) begin
    low_q    <= {1'b0, row_q[0]} + {1'b0, row_q[1][CHUNK_W-1:0], CHUNK_W'(0)};
    middle_q <= row_q[1][ROW_W-1:CHUNK_W];
    top_q    <= HIGH_W'(row_q[2]);
  end

  // High word
  always_ff @(posedge clk) begin
    product <= {top_q + HIGH_W'(middle_q) + HIGH_W'(low_q[ROW_W]), low_q[ROW_W-1:0]};
  end

endmodule
