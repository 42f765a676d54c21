// DDM row exponent proof harness

module row_formal
  import mrs_pkg::*;
#(
  localparam int unsigned ROW_W = TX_W,
  localparam int unsigned ROWS_MAX = N_TX_MAX,
  localparam int unsigned GROUP_LANES = 4,
  localparam int unsigned GROUPS = N_RX / GROUP_LANES,
  localparam int unsigned GROUP_W = $clog2(GROUPS),
  localparam int unsigned ADDR_W = 1 + ROW_W + GROUP_W,
  localparam int unsigned WORD_W = GROUP_LANES * $bits(mrs_cplx16_t),
  localparam int unsigned SHIFT_W = DDM_EXP_W,
  localparam int unsigned BITS_W = 6,
  localparam int unsigned ROW_KEEP = SAMPLE_W - 1,
  localparam int unsigned EXP_BIAS = 16,
  localparam int unsigned ROW_CYCLES_MIN = 5,
  localparam int unsigned AGE_W = 3,
  localparam int unsigned WIDE_W = 64
) (
  input logic clk,
  input logic reset,

  // Rows and their sums
  input logic                            row_choice,
  input logic [ROW_W-1:0]                rows_choice,
  input logic                            half_choice,
  input logic [ N_RX-1:0][DDM_SUM_W-1:0] sum_i_choice,
  input logic [ N_RX-1:0][DDM_SUM_W-1:0] sum_q_choice
);

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q && !reset;

  logic                        row_valid;
  logic                        row_half;
  logic        [    ROW_W-1:0] row_index;
  logic                        row_first;
  logic                        row_last;
  logic signed [DDM_SUM_W-1:0] sum_i        [N_RX];
  logic signed [DDM_SUM_W-1:0] sum_q        [N_RX];
  logic                        ram_we;
  logic        [   ADDR_W-1:0] ram_waddr;
  logic        [   WORD_W-1:0] ram_wdata;
  logic                        row_we;
  logic                        row_we_half;
  logic        [    ROW_W-1:0] row_we_index;
  logic        [  SHIFT_W-1:0] row_shift;
  logic                        done;
  logic                        done_half;
  logic        [  SHIFT_W-1:0] done_shift;

  logic signed [DDM_SUM_W-1:0] hold_i_q     [N_RX];
  logic signed [DDM_SUM_W-1:0] hold_q_q     [N_RX];
  logic        [    ROW_W-1:0] rows;
  logic        [    ROW_W-1:0] rows_q;
  logic        [    ROW_W-1:0] next_row_q;
  logic                        half_q;
  logic        [    AGE_W-1:0] age_q;
  logic                        seen_q;
  logic                        seen_last_q;

  mrs_snap_ddm_row u_row (
    .clk         (clk),
    .rst_n       (rst_n),
    .row_valid   (row_valid),
    .row_half    (row_half),
    .row_index   (row_index),
    .row_first   (row_first),
    .row_last    (row_last),
    .sum_i       (sum_i),
    .sum_q       (sum_q),
    .ram_we      (ram_we),
    .ram_waddr   (ram_waddr),
    .ram_wdata   (ram_wdata),
    .row_we      (row_we),
    .row_we_half (row_we_half),
    .row_we_index(row_we_index),
    .row_shift   (row_shift),
    .done        (done),
    .done_half   (done_half),
    .done_shift  (done_shift)
  );

  //--------------------------------------------------------------------------
  // Row source

  // Count the cycles since the last row, up to the idle value
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '1;
    end else if (row_valid) begin
      age_q <= AGE_W'(1);
    end else if (age_q != '1) begin
      age_q <= age_q + 1'b1;
    end
  end

  // Send rows 0 to M - 1 of each detection in order, at least five cycles apart
  assign rows      = (rows_choice < ROW_W'(2)) ? ROW_W'(2)
                   : (rows_choice > ROW_W'(ROWS_MAX)) ? ROW_W'(ROWS_MAX) : rows_choice;
  assign row_valid = rst_n && (age_q >= AGE_W'(ROW_CYCLES_MIN)) && row_choice;
  assign row_index = next_row_q;
  assign row_first = (next_row_q == '0);
  assign row_last = (next_row_q == (row_first ? rows : rows_q) - 1'b1);
  assign row_half = row_first ? half_choice : half_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_row_q <= '0;
    end else if (row_valid) begin
      next_row_q <= row_last ? '0 : next_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid && row_first) begin
      rows_q <= rows;
      half_q <= half_choice;
    end
  end

  // Hold the sums from one row to the next
  for (genvar r = 0; r < N_RX; r++) begin : g_sum
    assign sum_i[r] = row_valid ? sum_i_choice[r] : hold_i_q[r];
    assign sum_q[r] = row_valid ? sum_q_choice[r] : hold_q_q[r];

    always_ff @(posedge clk) begin
      hold_i_q[r] <= sum_i[r];
      hold_q_q[r] <= sum_q[r];
    end
  end

  //--------------------------------------------------------------------------
  // Expected values

  logic        [   WIDE_W-1:0] row_or;
  logic        [   WIDE_W-1:0] det_or;
  logic        [   WIDE_W-1:0] hold_or;
  logic        [   WIDE_W-1:0] row_or_q;
  logic        [   WIDE_W-1:0] det_or_q;
  logic        [   WIDE_W-1:0] done_or_q;
  logic        [    ROW_W-1:0] index_q;
  logic                        last_q;
  logic        [   BITS_W-1:0] row_length;
  logic        [   BITS_W-1:0] det_length;
  logic        [   BITS_W-1:0] det_length_q;
  logic        [   BITS_W-1:0] done_length_q;
  logic        [  SHIFT_W-1:0] expect_row_shift;
  logic        [  SHIFT_W-1:0] expect_done_shift;
  logic signed [DDM_EXP_W-1:0] expect_exp;
  logic signed [DDM_EXP_W-1:0] handed_exp;

  // Find the bit length by a search from the top bit
  function automatic logic [BITS_W-1:0] bit_length(input logic [WIDE_W-1:0] value);
    logic found;
    bit_length = '0;
    found      = 1'b0;
    for (int b = WIDE_W - 1; b >= 0; b--) begin
      if (!found && value[b]) begin
        bit_length = BITS_W'(b + 1);
        found      = 1'b1;
      end
    end
  endfunction

  // Take |a| of a part, less one when negative
  function automatic logic [WIDE_W-1:0] magnitude_of(input logic signed [DDM_SUM_W-1:0] part);
    magnitude_of = WIDE_W'(part < 0 ? ~part : part);
  endfunction

  // OR the parts of the row and of the detection so far
  always_comb begin
    row_or = '0;
    for (int r = 0; r < N_RX; r++) begin
      row_or = row_or | magnitude_of(sum_i[r]) | magnitude_of(sum_q[r]);
    end
  end

  always_comb begin
    hold_or = '0;
    for (int r = 0; r < N_RX; r++) begin
      hold_or = hold_or | magnitude_of(hold_i_q[r]) | magnitude_of(hold_q_q[r]);
    end
  end

  assign det_or     = row_first ? row_or : (det_or_q | row_or);
  assign row_length = bit_length(row_or);
  assign det_length = bit_length(det_or);

  always_ff @(posedge clk) begin
    if (row_valid) begin
      row_or_q     <= row_or;
      det_or_q     <= det_or;
      det_length_q <= det_length;
      index_q      <= row_index;
      last_q       <= row_last;
    end
    if (row_valid && row_last) begin
      done_or_q     <= det_or;
      done_length_q <= det_length;
    end
  end

  always_ff @(posedge clk) begin
    if (init_q) begin
      seen_q      <= 1'b0;
      seen_last_q <= 1'b0;
    end else begin
      seen_q      <= seen_q || row_valid;
      seen_last_q <= seen_last_q || (row_valid && row_last);
    end
  end

  // Expect max(B - 15, 0) for a row and max(B - 14, 0) for the detection
  assign expect_row_shift = SHIFT_W'((bit_length(
    row_or_q
  ) > BITS_W'(ROW_KEEP)) ? bit_length(
    row_or_q
  ) - BITS_W'(ROW_KEEP) : '0);
  assign expect_done_shift = SHIFT_W'((done_length_q > BITS_W'(DDM_OUT_BITS))
                                      ? done_length_q - BITS_W'(DDM_OUT_BITS) : '0);

  // Form the exponent e = s - 16 as the demultiplexer does
  assign expect_exp = DDM_EXP_W'(int'(expect_done_shift) - int'(EXP_BIAS));
  assign handed_exp = DDM_EXP_W'(done_shift - SHIFT_W'(EXP_BIAS));

  // Accept m for part a when m * 2^s <= a < (m + 1) * 2^s
  function automatic logic mantissa_exact(input logic signed [SAMPLE_W-1:0] mantissa,
                                          input logic signed [DDM_SUM_W-1:0] part,
                                          input logic [SHIFT_W-1:0] shift);
    logic signed [WIDE_W-1:0] low;
    logic signed [WIDE_W-1:0] step;
    low            = WIDE_W'(mantissa) <<< shift;
    step           = WIDE_W'(1) << shift;
    mantissa_exact = (low <= WIDE_W'(part)) && (WIDE_W'(part) < low + step);
  endfunction

  logic        [    GROUP_W-1:0] expect_group;
  logic                          words_exact;
  mrs_cplx16_t [GROUP_LANES-1:0] words;

  assign expect_group = GROUP_W'(age_q - AGE_W'(2));
  assign words        = ram_wdata;

  always_comb begin
    words_exact = 1'b1;
    for (int l = 0; l < GROUP_LANES; l++) begin
      words_exact = words_exact &&
        mantissa_exact(words[l].i, hold_i_q[GROUP_LANES*expect_group+l], row_shift) &&
        mantissa_exact(words[l].q, hold_q_q[GROUP_LANES*expect_group+l], row_shift);
    end
  end

  //--------------------------------------------------------------------------
  // Properties

  // Check in reset cycles too, because the shift and bit length registers keep
  // their values across a reset
  always @(posedge clk) begin
    if (!init_q) begin
      a_row_bits : assert (!row_valid || (u_row.row_bits == row_length));
      a_det_bits : assert (!row_valid || (u_row.det_bits == det_length));
      a_row_we : assert (row_we == (age_q == AGE_W'(1)));
      a_row_shift : assert (!seen_q || (row_shift == expect_row_shift));
      a_row_tag : assert (!seen_q || ((row_we_index == index_q) && (row_we_half == half_q)));
      a_done : assert (done == ((age_q == AGE_W'(5)) && last_q));
      a_done_shift : assert (!seen_last_q || (done_shift == expect_done_shift));
      a_done_half : assert (!done || (done_half == half_q));
      a_exponent : assert (!done || (handed_exp == expect_exp));
      a_ram_we : assert (ram_we == ((age_q >= AGE_W'(2)) && (age_q <= AGE_W'(5))));
      a_ram_addr : assert (!ram_we || (ram_waddr == {half_q, index_q, expect_group}));
      a_ram_data : assert (!ram_we || words_exact);
    end
  end

  //--------------------------------------------------------------------------
  // Invariants for the induction step

  always @(posedge clk) begin
    if (!init_q) begin
      a_row_width : assert (!seen_q || (((row_or_q | det_or_q) >> (DDM_SUM_W - 1)) == '0));
      a_done_width : assert (!seen_last_q || ((done_or_q >> (DDM_SUM_W - 1)) == '0));
      a_bits_held : assert (!seen_q || (u_row.bits_q == det_length_q));
      a_det_or : assert (!seen_q || (bit_length(det_or_q) == det_length_q));
      a_done_or : assert (!seen_last_q || (bit_length(done_or_q) == done_length_q));
      a_writing : assert (u_row.writing_q == ((age_q >= AGE_W'(1)) && (age_q <= AGE_W'(4))));
      a_group : assert (!u_row.writing_q || (u_row.group_q == GROUP_W'(age_q - AGE_W'(1))));
      a_last : assert (!seen_q || (u_row.last_q == last_q));
      a_held_sums : assert ((age_q < AGE_W'(2)) || (age_q > AGE_W'(5)) || (hold_or == row_or_q));
      a_seen : assert ((age_q == '1) || seen_q);
      a_seen_last : assert (!seen_q || !last_q || seen_last_q);
      a_rows : assert ((rows_q >= ROW_W'(2)) && (rows_q <= ROW_W'(ROWS_MAX)) || !seen_q);
      a_next_row : assert (next_row_q == '0 || (seen_q && next_row_q < rows_q));
    end
  end

endmodule
