// DDM band power

module mrs_snap_ddm_power
  import mrs_pkg::*;
#(
  localparam int unsigned ROW_W = TX_W,
  localparam int unsigned GROUP_LANES = 4,
  localparam int unsigned GROUPS = N_RX / GROUP_LANES,
  localparam int unsigned GROUP_W = $clog2(GROUPS),
  localparam int unsigned ADDR_W = 1 + ROW_W + GROUP_W,
  localparam int unsigned WORD_W = GROUP_LANES * $bits(mrs_cplx16_t),
  localparam int unsigned PARTS = 2 * GROUP_LANES,
  localparam int unsigned SHIFT_W = DDM_EXP_W,
  localparam int unsigned SQUARE_W = 2 * (SAMPLE_W - 2) + 1,
  localparam int unsigned PAIR_W = SQUARE_W + 1,
  localparam int unsigned QUAD_W = SQUARE_W + 2,
  localparam int unsigned GROUP_SUM_W = SQUARE_W + 3,
  localparam int unsigned STAGES = 7
) (
  input logic clk,
  input logic rst_n,

  // Detection to measure, with its output shift and row shifts
  input logic               start,
  input logic               start_half,
  input logic [  ROW_W-1:0] rows,
  input logic [SHIFT_W-1:0] shift,
  input logic [SHIFT_W-1:0] row_shift [N_TX_MAX],

  // Result buffer reads, taken only in cycles that calibration leaves free
  input  logic              grant,
  output logic              ram_re,
  output logic [ADDR_W-1:0] ram_raddr,
  input  logic [WORD_W-1:0] ram_rdata,

  // Power of each row in order
  output logic                   power_valid,
  output logic [      ROW_W-1:0] power_row,
  output logic                   power_last,
  output logic [DDM_POWER_W-1:0] power_value
);

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic             row_start;
    logic             row_end;
    logic             last;
  } tag_t;

  logic                          reading_q;
  logic                          half_q;
  logic        [      ROW_W-1:0] row_q;
  logic        [    GROUP_W-1:0] group_q;
  logic                          row_end;
  logic        [     STAGES-1:0] valid_q;
  tag_t                          tag_q          [ STAGES];
  tag_t                          issue_tag;
  logic        [    SHIFT_W-1:0] read_shift_q;
  logic        [    SHIFT_W-1:0] read_row_shift;
  mrs_cplx16_t [GROUP_LANES-1:0] word;
  logic signed [   SAMPLE_W-1:0] part           [  PARTS];
  logic signed [   SAMPLE_W-1:0] scaled         [  PARTS];
  logic signed [   SAMPLE_W-1:0] scaled_q       [  PARTS];
  logic        [   SQUARE_W-1:0] square_q       [  PARTS];
  logic        [     PAIR_W-1:0] pair_q         [PARTS/2];
  logic        [     QUAD_W-1:0] quad_q         [PARTS/4];
  logic        [GROUP_SUM_W-1:0] group_sum_q;
  logic        [DDM_POWER_W-1:0] group_ext;
  logic        [DDM_POWER_W-1:0] acc_value;

  // Step through the words of the detection, row by row
  assign ram_re    = reading_q && grant;
  assign ram_raddr = {half_q, row_q, group_q};
  assign row_end   = (group_q == GROUP_W'(GROUPS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
    end else if (start) begin
      reading_q <= 1'b1;
    end else if (ram_re && row_end && (row_q == rows - 1'b1)) begin
      reading_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_q  <= 1'b0;
      row_q   <= '0;
      group_q <= '0;
    end else if (start) begin
      half_q  <= start_half;
      row_q   <= '0;
      group_q <= '0;
    end else if (ram_re) begin
      group_q <= group_q + 1'b1;
      if (row_end) begin
        row_q <= row_q + 1'b1;
      end
    end
  end

  // Carry the row and its end through the pipeline
  assign issue_tag.row       = row_q;
  assign issue_tag.row_start = (group_q == '0);
  assign issue_tag.row_end   = row_end;
  assign issue_tag.last      = row_end && (row_q == rows - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], ram_re};
    end
  end

  always_ff @(posedge clk) begin
    tag_q[0] <= issue_tag;
    for (int s = 1; s < STAGES; s++) begin
      tag_q[s] <= tag_q[s-1];
    end
  end

  // Shift that finishes the rounding of the row. A row past the last reads
  // zero, which keeps the netlist defined.
  assign read_row_shift = (row_q < ROW_W'(N_TX_MAX)) ? row_shift[row_q] : '0;

  always_ff @(posedge clk) begin
    if (ram_re) begin
      read_shift_q <= shift - read_row_shift;
    end
  end

  // Round the eight parts of the word
  assign word = ram_rdata;

  for (genvar l = 0; l < GROUP_LANES; l++) begin : g_part
    assign part[2*l]   = word[l].i;
    assign part[2*l+1] = word[l].q;
  end

  for (genvar n = 0; n < PARTS; n++) begin : g_round
    mrs_snap_ddm_round u_round (
      .mantissa(part[n]),
      .shift   (read_shift_q),
      .value   (scaled[n])
    );
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      scaled_q <= scaled;
    end
  end

  // Square, then add in pairs over three stages. An output part is at most
  // 2^14 in magnitude, so its square fits 29 bits.
  always_ff @(posedge clk) begin
    for (int n = 0; n < PARTS; n++) begin
      square_q[n] <= SQUARE_W'(scaled_q[n] * scaled_q[n]);
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < PARTS / 2; n++) begin
      pair_q[n] <= PAIR_W'(square_q[2*n]) + PAIR_W'(square_q[2*n+1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int n = 0; n < PARTS / 4; n++) begin
      quad_q[n] <= QUAD_W'(pair_q[2*n]) + QUAD_W'(pair_q[2*n+1]);
    end
  end

  always_ff @(posedge clk) begin
    group_sum_q <= GROUP_SUM_W'(quad_q[0]) + GROUP_SUM_W'(quad_q[1]);
  end

  // Accumulate the four words of the row
  assign group_ext = DDM_POWER_W'(group_sum_q);

  mrs_snap_ddm_acc #(
    .WIDTH(DDM_POWER_W),
    .LOW_W(DDM_POWER_W / 2)
  ) u_acc (
    .clk     (clk),
    .en      (valid_q[5]),
    .clear   (tag_q[5].row_start),
    .x       (group_ext),
    .y       ('0),
    .z       ('0),
    .carry_in(1'b0),
    .value   (acc_value)
  );

  // Hand on the power at the row's last word
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_valid <= 1'b0;
    end else begin
      power_valid <= valid_q[6] && tag_q[6].row_end;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[6] && tag_q[6].row_end) begin
      power_row   <= tag_q[6].row;
      power_last  <= tag_q[6].last;
      power_value <= acc_value;
    end
  end

endmodule
