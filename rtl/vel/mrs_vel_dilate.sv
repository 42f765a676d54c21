// Dilation pass into the kept map

module mrs_vel_dilate
  import mrs_pkg::*;
  import mrs_vel_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Map cells in scan order, one per cycle while valid
  input logic          cell_valid,
  input mrs_vel_cell_t cell_data,

  // Kept-map word writes
  output logic                   wr_en,
  output logic [KEPT_ADDR_W-1:0] wr_addr,
  output logic [KEPT_WORD_W-1:0] wr_data,

  // Pass state: start at the first cell, finish at the last write, done after it
  output logic start,
  output logic busy,
  output logic finish,
  output logic done
);

  localparam logic [DOPPLER_W-1:0] COL_LAST = DOPPLER_W'(N_DOPPLER - 1);

  // Largest of three entries, from three compares side by side
  function automatic logic [NCI_W-1:0] max3(logic [NCI_W-1:0] a, logic [NCI_W-1:0] b,
                                            logic [NCI_W-1:0] c);
    logic a_b;
    logic a_c;
    logic b_c;
    a_b = a >= b;
    a_c = a >= c;
    b_c = b >= c;
    if (a_b && a_c) begin
      return a;
    end else if (b_c) begin
      return b;
    end else begin
      return c;
    end
  endfunction

  // Cell of the pipeline: out_row is the row whose vertical maximum the cell completes
  typedef struct packed {
    logic                 top;
    logic                 flush;
    logic [RANGE_W-1:0]   out_row;
    logic [DOPPLER_W-1:0] col;
    logic [NCI_W-1:0]     value;
  } lane_t;

  // Take the cells, then a row of zeros below the last one to close the bottom edge
  logic                  flush_on;
  logic  [  RANGE_W-1:0] flush_row;
  logic  [DOPPLER_W-1:0] flush_col;
  logic                  in_valid_q;
  lane_t                 in_q;

  assign start = cell_valid && !busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_on   <= 1'b0;
      flush_row  <= '0;
      flush_col  <= '0;
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= cell_valid || flush_on;
      if (cell_valid && cell_data.last) begin
        flush_on  <= 1'b1;
        flush_row <= cell_data.range;
        flush_col <= '0;
      end else if (flush_on) begin
        flush_on  <= (flush_col != COL_LAST);
        flush_col <= flush_col + DOPPLER_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cell_valid) begin
      in_q <= '{
          top: (cell_data.range == '0),
          flush: 1'b0,
          out_row: cell_data.range - RANGE_W'(1),
          col: cell_data.doppler,
          value: cell_data.value
      };
    end else begin
      in_q <= '{top: 1'b0, flush: 1'b1, out_row: flush_row, col: flush_col, value: '0};
    end
  end

  // Line buffer: the two rows above the cell at each column, the older one high
  logic                vert_valid_q;
  lane_t               vert_q;
  logic  [2*NCI_W-1:0] above;
  logic  [  NCI_W-1:0] above_older;
  logic  [  NCI_W-1:0] above_recent;

  mrs_ram_1r1w #(
    .DEPTH(N_DOPPLER),
    .WIDTH(2 * NCI_W)
  ) u_lines (
    .clk  (clk),
    .we   (vert_valid_q),
    .waddr(vert_q.col),
    .wdata({vert_q.top ? NCI_W'(0) : above_recent, vert_q.value}),
    .re   (in_valid_q),
    .raddr(in_q.col),
    .rdata(above)
  );

  assign above_older  = above[NCI_W+:NCI_W];
  assign above_recent = above[NCI_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vert_valid_q <= 1'b0;
    end else begin
      vert_valid_q <= in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    vert_q <= in_q;
  end

  // Vertical maximum of the row above the cell
  logic                 col_valid_q;
  logic                 col_final_q;
  logic [  RANGE_W-1:0] col_row_q;
  logic [DOPPLER_W-1:0] col_q;
  logic [    NCI_W-1:0] col_max_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      col_valid_q <= 1'b0;
    end else begin
      col_valid_q <= vert_valid_q && !vert_q.top;
    end
  end

  always_ff @(posedge clk) begin
    col_final_q <= vert_q.flush;
    col_row_q   <= vert_q.out_row;
    col_q       <= vert_q.col;
    col_max_q   <= max3(above_older, above_recent, vert_q.value);
  end

  // Horizontal maximum with the Doppler wrap. Word 0 waits for column 127 and is
  // written in the cycle after word 31.
  logic [      NCI_W-1:0] prev1_q;
  logic [      NCI_W-1:0] prev2_q;
  logic [      NCI_W-1:0] col0_q;
  logic [      NCI_W-1:0] col1_q;
  logic [      NCI_W-1:0] lanes_q      [LANES-1];
  logic [      NCI_W-1:0] head_q       [LANES-1];
  logic [      NCI_W-1:0] middle;
  logic [      NCI_W-1:0] wrap_high;
  logic [      NCI_W-1:0] wrap_low;
  logic [  DOPPLER_W-1:0] middle_col;
  logic                   row_end;
  logic                   word_end;
  logic                   pend_q;
  logic                   pend_final_q;
  logic [    RANGE_W-1:0] pend_row_q;
  logic [KEPT_WORD_W-1:0] pend_data_q;
  logic                   wr_final_q;

  assign middle     = max3(prev2_q, prev1_q, col_max_q);
  assign wrap_high  = max3(prev1_q, col_max_q, col0_q);
  assign wrap_low   = max3(col_max_q, col0_q, col1_q);
  assign middle_col = col_q - DOPPLER_W'(1);

  always_ff @(posedge clk) begin
    if (col_valid_q) begin
      prev2_q <= prev1_q;
      prev1_q <= col_max_q;
      if (col_q == DOPPLER_W'(0)) begin
        col0_q <= col_max_q;
      end
      if (col_q == DOPPLER_W'(1)) begin
        col1_q <= col_max_q;
      end
      if (col_q >= DOPPLER_W'(2)) begin
        if (middle_col < DOPPLER_W'(LANES)) begin
          head_q[middle_col[LANE_W-1:0]-LANE_W'(1)] <= middle;
        end else if (middle_col[LANE_W-1:0] != '1) begin
          lanes_q[middle_col[LANE_W-1:0]] <= middle;
        end
      end
    end
  end

  // Collect words
  assign row_end  = col_valid_q && (col_q == COL_LAST);
  assign word_end = col_valid_q && (col_q[LANE_W-1:0] == '0) && (col_q >= DOPPLER_W'(2 * LANES));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en        <= 1'b0;
      wr_final_q   <= 1'b0;
      pend_q       <= 1'b0;
      pend_final_q <= 1'b0;
    end else begin
      wr_en      <= row_end || word_end || pend_q;
      wr_final_q <= !row_end && !word_end && pend_q && pend_final_q;
      if (row_end) begin
        pend_q       <= 1'b1;
        pend_final_q <= col_final_q;
      end else if (!word_end) begin
        pend_q       <= 1'b0;
        pend_final_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_end) begin
      wr_addr     <= {col_row_q, COL_WORD_W'(N_DOPPLER / LANES - 1)};
      wr_data     <= {wrap_high, middle, lanes_q[1], lanes_q[0]};
      pend_row_q  <= col_row_q;
      pend_data_q <= {head_q[2], head_q[1], head_q[0], wrap_low};
    end else if (word_end) begin
      wr_addr <= {col_row_q, middle_col[DOPPLER_W-1:LANE_W]};
      wr_data <= {middle, lanes_q[2], lanes_q[1], lanes_q[0]};
    end else if (pend_q) begin
      wr_addr <= {pend_row_q, COL_WORD_W'(0)};
      wr_data <= pend_data_q;
    end
  end

  // Pass state
  assign finish = wr_en && wr_final_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= finish;
      if (start) begin
        busy <= 1'b1;
      end else if (finish) begin
        busy <= 1'b0;
      end
    end
  end

endmodule
