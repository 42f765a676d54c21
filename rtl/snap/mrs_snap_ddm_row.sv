// DDM row exponent and mantissas

module mrs_snap_ddm_row
  import mrs_pkg::*;
#(
  localparam int unsigned ROW_W = TX_W,
  localparam int unsigned GROUP_LANES = 4,
  localparam int unsigned GROUPS = N_RX / GROUP_LANES,
  localparam int unsigned GROUP_W = $clog2(GROUPS),
  localparam int unsigned ADDR_W = 1 + ROW_W + GROUP_W,
  localparam int unsigned WORD_W = GROUP_LANES * $bits(mrs_cplx16_t),
  localparam int unsigned MAG_W = DDM_SUM_W - 1,
  localparam int unsigned BITS_W = $clog2(MAG_W + 1),
  localparam int unsigned SHIFT_W = DDM_EXP_W,
  localparam int unsigned KEEP_BITS = SAMPLE_W - 1
) (
  input logic clk,
  input logic rst_n,

  // Sums of a finished row, stable for four cycles after row_valid
  input logic                        row_valid,
  input logic                        row_half,
  input logic        [    ROW_W-1:0] row_index,
  input logic                        row_first,
  input logic                        row_last,
  input logic signed [DDM_SUM_W-1:0] sum_i    [N_RX],
  input logic signed [DDM_SUM_W-1:0] sum_q    [N_RX],

  // Mantissas to the result buffer, four receivers a word
  output logic              ram_we,
  output logic [ADDR_W-1:0] ram_waddr,
  output logic [WORD_W-1:0] ram_wdata,

  // Shift of each row's mantissas
  output logic               row_we,
  output logic               row_we_half,
  output logic [  ROW_W-1:0] row_we_index,
  output logic [SHIFT_W-1:0] row_shift,

  // Output shift of the detection, once its last word is written
  output logic               done,
  output logic               done_half,
  output logic [SHIFT_W-1:0] done_shift
);

  logic        [      MAG_W-1:0] magnitude;
  logic        [     BITS_W-1:0] row_bits;
  logic        [     BITS_W-1:0] det_bits;
  logic        [    SHIFT_W-1:0] keep_shift;
  logic        [     BITS_W-1:0] bits_q;
  logic        [    SHIFT_W-1:0] shift_q;
  logic                          half_q;
  logic        [      ROW_W-1:0] index_q;
  logic                          last_q;
  logic                          writing_q;
  logic        [    GROUP_W-1:0] group_q;
  logic        [    SHIFT_W-1:0] det_shift_q;
  mrs_cplx16_t [GROUP_LANES-1:0] mantissas;

  // OR the magnitudes of the row, |a| for a >= 0 and |a| - 1 otherwise
  always_comb begin
    magnitude = '0;
    for (int r = 0; r < N_RX; r++) begin
      magnitude = magnitude | MAG_W'(sum_i[r] ^ (sum_i[r] >>> (DDM_SUM_W - 1)));
      magnitude = magnitude | MAG_W'(sum_q[r] ^ (sum_q[r] >>> (DDM_SUM_W - 1)));
    end
  end

  // Find the bit length
  always_comb begin
    row_bits = '0;
    for (int b = 0; b < MAG_W; b++) begin
      if (magnitude[b]) begin
        row_bits = BITS_W'(b + 1);
      end
    end
  end

  // Keep 15 magnitude bits of the row and the detection's largest bit length.
  // A row shift never reaches the detection's output shift, so rounding the
  // kept mantissa later gives the same result as rounding the whole sum.
  assign keep_shift = (row_bits > BITS_W'(KEEP_BITS)) ? SHIFT_W'(row_bits - KEEP_BITS) : '0;
  assign det_bits   = (row_first || row_bits > bits_q) ? row_bits : bits_q;

  always_ff @(posedge clk) begin
    if (row_valid) begin
      shift_q <= keep_shift;
      bits_q  <= det_bits;
      half_q  <= row_half;
      index_q <= row_index;
      last_q  <= row_last;
    end
  end

  // Output shift of the detection
  always_ff @(posedge clk) begin
    if (row_valid && row_last) begin
      det_shift_q <= SHIFT_W'((det_bits > BITS_W'(DDM_OUT_BITS)) ? det_bits - BITS_W'(DDM_OUT_BITS)
                                                                : '0);
    end
  end

  assign row_we_half  = half_q;
  assign row_we_index = index_q;
  assign row_shift    = shift_q;

  // Write the four words of the row, one per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writing_q <= 1'b0;
      group_q   <= '0;
      row_we    <= 1'b0;
      ram_we    <= 1'b0;
      done      <= 1'b0;
    end else begin
      row_we <= row_valid;
      ram_we <= writing_q;
      done   <= writing_q && last_q && (group_q == GROUP_W'(GROUPS - 1));
      if (row_valid) begin
        writing_q <= 1'b1;
        group_q   <= '0;
      end else if (writing_q) begin
        writing_q <= (group_q != GROUP_W'(GROUPS - 1));
        group_q   <= group_q + 1'b1;
      end
    end
  end

  // Shift four receivers to their mantissas
  for (genvar l = 0; l < GROUP_LANES; l++) begin : g_mantissa
    logic signed [DDM_SUM_W-1:0] part_i;
    logic signed [DDM_SUM_W-1:0] part_q;

    assign part_i         = sum_i[GROUP_LANES*group_q+l];
    assign part_q         = sum_q[GROUP_LANES*group_q+l];
    assign mantissas[l].i = SAMPLE_W'(part_i >>> shift_q);
    assign mantissas[l].q = SAMPLE_W'(part_q >>> shift_q);
  end

  always_ff @(posedge clk) begin
    ram_waddr <= {half_q, index_q, group_q};
    ram_wdata <= mantissas;
  end

  assign done_half  = half_q;
  assign done_shift = det_shift_q;

endmodule
