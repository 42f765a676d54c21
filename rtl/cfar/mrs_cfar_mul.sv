// Pipelined 47 by 16 multiplier

module mrs_cfar_mul #(
  localparam int unsigned A_W = 47,
  localparam int unsigned B_W = 16,
  localparam int unsigned P_W = A_W + B_W,
  localparam int unsigned CHUNK_W = 16,
  localparam int unsigned BYTE_W = 8,
  localparam int unsigned CHUNKS = 3,
  localparam int unsigned BYTES = 2,
  localparam int unsigned PART_W = CHUNK_W + BYTE_W,
  localparam int unsigned ROW_W = CHUNK_W + B_W,
  localparam int unsigned HIGH_W = P_W - ROW_W
) (
  input  logic           clk,
  input  logic [A_W-1:0] a,
  input  logic [B_W-1:0] b,
  output logic [P_W-1:0] product
);

  logic [CHUNKS*CHUNK_W-1:0] a_wide;
  logic [        PART_W-1:0] part_q   [CHUNKS] [BYTES];
  logic [         ROW_W-1:0] row_q    [CHUNKS];
  logic [           ROW_W:0] low_q;
  logic [       CHUNK_W-1:0] middle_q;
  logic [        HIGH_W-1:0] top_q;

  assign a_wide = (CHUNKS * CHUNK_W)'(a);

  // Chunk by byte products
  always_ff @(posedge clk) begin
    for (int i = 0; i < CHUNKS; i++) begin
      for (int j = 0; j < BYTES; j++) begin
        part_q[i][j] <= a_wide[i*CHUNK_W+:CHUNK_W] * b[j*BYTE_W+:BYTE_W];
      end
    end
  end

  // Rows of chunk times b
  always_ff @(posedge clk) begin
    for (int i = 0; i < CHUNKS; i++) begin
      row_q[i] <= ROW_W'(part_q[i][0]) + (ROW_W'(part_q[i][1]) << BYTE_W);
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
