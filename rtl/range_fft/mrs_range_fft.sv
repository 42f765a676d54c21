// Range FFT

module mrs_range_fft
  import mrs_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
        mrs_cfg_if.unit  cfg,
        mrs_tbl_if.unit  tbl,
        mrs_hs_if.sink   smp,
        mrs_wr_if.client rc_wr,
        mrs_acq_if.rfft  acq,
        mrs_evt_if.rfft  evt
);

  // The whole transform moves in lock step on one enable, so every stage knows
  // its block position from a counter. The input counter starts one sample
  // before block 0 and the core's output counter trails it by its latency.
  localparam int unsigned IN_DEPTH = 2;
  localparam int unsigned CNT_W = SAMP_IDX_W + 2;
  localparam logic [CNT_W-1:0] IN_CNT_RESET = '1;
  localparam int unsigned BLOCKS = 4;
  localparam int unsigned FLIGHT_W = 3;

  typedef struct packed {
    logic              slot;
    logic [RX_W-1:0]   rx;
    logic [TX_W-1:0]   tx;
    logic [LOOP_W-1:0] loop;
    logic [8:0]        n_range;
    logic [TX_W-1:0]   n_tx;
    logic              bfp;
  } block_t;

  // Input queue
  mrs_smp_t                             head;
  logic        [  $bits(mrs_smp_t)-1:0] head_bits;
  logic                                 head_valid;
  logic                                 head_pop;
  logic        [$clog2(IN_DEPTH+1)-1:0] in_count;

  // Block generator
  logic        [             CNT_W-1:0] in_cnt;
  logic        [             CNT_W-1:0] in_cnt_next;
  logic                                 at_start;
  logic                                 block_real;
  logic                                 block_pad;
  logic                                 start_real;
  logic                                 start_dummy;
  logic                                 end_take;
  logic                                 mid_take;
  logic                                 in_ok;
  logic                                 en;
  logic                                 take;
  logic        [          FLIGHT_W-1:0] in_flight;
  mrs_cond_t                            in_sample;
  logic        [                   7:0] shift_q;
  logic                                 table_set_q;
  block_t                               blocks        [BLOCKS];
  logic        [            BLOCKS-1:0] block_real_q;

  // Output side
  logic        [             CNT_W-1:0] out_cnt;
  logic        [        SAMP_IDX_W-1:0] out_pos;
  logic        [        SAMP_IDX_W-1:0] out_bin;
  block_t                               out_block;
  logic                                 out_valid;
  logic                                 out_keep;
  mrs_cplx16_t                          out_sample;
  logic                                 out_flag;
  logic                                 out_clamp;
  logic                                 out_accept;
  logic                                 line_sat;
  logic                                 line_sat_next;
  logic                                 end_ready;

  // Table writes
  logic                                 table_we;
  logic                                 unused_table;
  logic                                 unused_count;

  mrs_fifo #(
    .WIDTH($bits(mrs_smp_t)),
    .DEPTH(IN_DEPTH)
  ) u_in_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (smp.valid),
    .in_ready (smp.ready),
    .in_data  (smp.data),
    .out_valid(head_valid),
    .out_ready(head_pop),
    .out_data (head_bits),
    .count    (in_count)
  );

  assign head         = mrs_smp_t'(head_bits);
  assign unused_count = ^{in_count, head.index};

  // Decide the next input slot: a real line starts at a block boundary, the
  // rest of a line is padded with zeros, and a frame end runs empty blocks
  // until the last line has left the transform
  assign in_cnt_next  = in_cnt + 1'b1;
  assign at_start     = (in_cnt_next[SAMP_IDX_W-1:0] == '0);
  assign start_real   = at_start && head_valid && !head.frame_end;
  assign start_dummy  = at_start && head_valid && head.frame_end && (in_flight != '0);
  assign end_take     = at_start && head_valid && head.frame_end && (in_flight == '0);
  assign mid_take     = !at_start && block_real && !block_pad;

  always_comb begin
    if (at_start) begin
      in_ok = start_real || start_dummy;
    end else if (mid_take) begin
      in_ok = head_valid;
    end else begin
      in_ok = 1'b1;
    end
  end

  assign en       = in_ok && out_accept;
  assign take     = en && (start_real || mid_take);
  assign head_pop = take || (end_take && end_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_cnt     <= IN_CNT_RESET;
      block_real <= 1'b0;
      block_pad  <= 1'b0;
    end else if (en) begin
      in_cnt <= in_cnt_next;
      if (at_start) begin
        block_real <= start_real;
        block_pad  <= take && head.line_last;
      end else if (take && head.line_last) begin
        block_pad <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      in_sample <= take ? head.sample : '0;
    end
  end

  // Take the frame's settings at each line start. Only one frame is ever inside
  // the transform, because a frame end flushes it before the next line enters.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_q     <= '0;
      table_set_q <= 1'b0;
    end else if (en && start_real) begin
      shift_q     <= cfg.ctx[head.slot].range_shift;
      table_set_q <= cfg.ctx[head.slot].table_set;
    end
  end

  // Describe each block as it enters
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_real_q <= '0;
    end else if (en && at_start) begin
      block_real_q[in_cnt_next[CNT_W-1:SAMP_IDX_W]] <= start_real;
    end
  end

  always_ff @(posedge clk) begin
    if (en && at_start) begin
      blocks[in_cnt_next[CNT_W-1:SAMP_IDX_W]].slot    <= head.slot;
      blocks[in_cnt_next[CNT_W-1:SAMP_IDX_W]].rx      <= head.rx;
      blocks[in_cnt_next[CNT_W-1:SAMP_IDX_W]].tx      <= head.tx;
      blocks[in_cnt_next[CNT_W-1:SAMP_IDX_W]].loop    <= head.loop;
      blocks[in_cnt_next[CNT_W-1:SAMP_IDX_W]].n_range <= cfg.ctx[head.slot].n_range;
      blocks[in_cnt_next[CNT_W-1:SAMP_IDX_W]].n_tx    <= cfg.ctx[head.slot].n_tx;
      blocks[in_cnt_next[CNT_W-1:SAMP_IDX_W]].bfp     <= cfg.ctx[head.slot].cube_bfp;
    end
  end

  // Count real lines between entry and the end of their output block
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (en) begin
      in_flight <= in_flight + FLIGHT_W'(start_real) - FLIGHT_W'(out_valid && (out_pos == '1));
    end
  end

  // Window and transform
  assign table_we     = tbl.wr && (tbl.id == TBL_RANGE_WINDOW) && (tbl.index < TBL_INDEX_W'(N_SAMP_MAX));
  assign unused_table = ^{tbl.index[TBL_INDEX_W-1:SAMP_IDX_W], tbl.data[31:16]};

  mrs_range_fft_core #(
    .CNT_W       (CNT_W),
    .IN_CNT_RESET(IN_CNT_RESET)
  ) u_core (
    .clk              (clk),
    .rst_n            (rst_n),
    .en               (en),
    .in_sample        (in_sample),
    .in_index         (in_cnt[SAMP_IDX_W-1:0]),
    .table_set        (table_set_q),
    .shift            (shift_q),
    .table_we         (table_we),
    .table_write_set  (tbl.set),
    .table_write_index(tbl.index[SAMP_IDX_W-1:0]),
    .table_write_data (tbl.data[15:0]),
    .out_cnt          (out_cnt),
    .out_sample       (out_sample),
    .out_flag         (out_flag),
    .out_clamp        (out_clamp)
  );

  // Describe the output bin; the transform leaves bins in bit-reversed order
  assign out_pos = out_cnt[SAMP_IDX_W-1:0];
  assign out_bin = {<<{out_pos}};
  assign out_block = blocks[out_cnt[CNT_W-1:SAMP_IDX_W]];
  assign out_valid = block_real_q[out_cnt[CNT_W-1:SAMP_IDX_W]];
  assign out_keep = ({1'b0, out_bin} < out_block.n_range);

  // Count one saturation event per line
  assign line_sat_next = ((out_pos == '0) ? 1'b0 : line_sat) | out_flag | (out_clamp && out_keep);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_sat <= 1'b0;
    end else if (en) begin
      line_sat <= line_sat_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.range_overflow      <= 1'b0;
      evt.range_overflow_slot <= 1'b0;
    end else begin
      evt.range_overflow      <= en && out_valid && (out_pos == '1) && line_sat_next;
      evt.range_overflow_slot <= out_block.slot;
    end
  end

  // Corner turn and range-cube writes
  mrs_range_fft_turn u_turn (
    .clk             (clk),
    .rst_n           (rst_n),
    .en              (en),
    .out_valid       (out_valid),
    .out_pos         (out_pos),
    .out_keep        (out_keep),
    .out_sample      (out_sample),
    .out_rx          (out_block.rx),
    .out_tx          (out_block.tx),
    .out_loop        (out_block.loop),
    .out_slot        (out_block.slot),
    .out_n_range     (out_block.n_range),
    .out_n_tx        (out_block.n_tx),
    .out_bfp         (out_block.bfp),
    .out_accept      (out_accept),
    .end_valid       (end_take),
    .end_slot        (head.slot),
    .end_aborted     (head.aborted),
    .end_ready       (end_ready),
    .rc_wr           (rc_wr),
    .done            (acq.done),
    .done_slot       (acq.done_slot),
    .done_aborted    (acq.done_aborted),
    .write_error     (evt.rc_write_error),
    .write_error_slot(evt.rc_write_error_slot)
  );

endmodule
