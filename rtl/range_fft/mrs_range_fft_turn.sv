// Range FFT chirp corner turn

module mrs_range_fft_turn
  import mrs_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Transform output, one bin per enabled cycle in bit-reversed order
  input  logic                         en,
  input  logic                         out_valid,
  input  logic        [SAMP_IDX_W-1:0] out_pos,
  input  logic                         out_keep,
  input  mrs_cplx16_t                  out_sample,
  input  logic        [      RX_W-1:0] out_rx,
  input  logic        [      TX_W-1:0] out_tx,
  input  logic        [    LOOP_W-1:0] out_loop,
  input  logic                         out_slot,
  input  logic        [           8:0] out_n_range,
  input  logic        [      TX_W-1:0] out_n_tx,
  input  logic                         out_bfp,
  output logic                         out_accept,

  // Frame end, after every line of the frame has left the transform
  input  logic end_valid,
  input  logic end_slot,
  input  logic end_aborted,
  output logic end_ready,

  // Range-cube writes and frame completion
         mrs_wr_if.client rc_wr,
  output logic            done,
  output logic            done_slot,
  output logic            done_aborted,
  output logic            write_error,
  output logic            write_error_slot
);

  localparam int unsigned BANK_DEPTH = 2 * N_RX * N_BLOCK_MAX;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned CUBE_SAMPLE_W = 2 * SAMPLE_W;
  localparam int unsigned PAIR_W = 2 * CUBE_SAMPLE_W;
  localparam int unsigned RX_PER_BEAT = AXI_DATA_W / PAIR_W;
  localparam int unsigned BEAT_IDX_W = $clog2(RX_PER_BEAT);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned REQ_DEPTH = 2;
  localparam int unsigned DATA_DEPTH = 4;
  localparam int unsigned DATA_CNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned ORDER_DEPTH = MAX_WR_OUTSTANDING;
  localparam int unsigned ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);

  typedef enum logic {
    JOB_CHIRP = 1'b0,
    JOB_END   = 1'b1
  } job_kind_e;

  typedef struct packed {
    job_kind_e         kind;
    logic              half;
    logic              slot;
    logic              aborted;
    logic              bfp;
    logic              hold;
    logic              alone;
    logic [TX_W-1:0]   tx;
    logic [LOOP_W-1:0] loop;
    logic [8:0]        n_range;
  } job_t;

  typedef enum logic {
    DRAIN_IDLE  = 1'b0,
    DRAIN_UNITS = 1'b1
  } drain_state_e;

  // Write side
  logic                                   write_half;
  logic         [                    1:0] half_busy;
  logic                                   chirp_start;
  logic                                   chirp_done;
  logic                                   chirp_push;
  logic                                   end_push;
  logic                                   bank_we          [2];
  logic         [        BANK_ADDR_W-1:0] bank_waddr;
  logic         [            BLOCK_W-1:0] bin_pair;

  // Job queue
  job_t                                   job_in;
  logic                                   job_in_valid;
  logic                                   job_in_ready;
  logic                                   job_valid;
  logic                                   job_pop;
  job_t                                   job;
  logic         [$clog2(JOB_DEPTH+1)-1:0] job_count;

  // Drain side
  drain_state_e                           drain_state;
  logic                                   drain_half;
  logic                                   drain_slot;
  logic                                   drain_bfp;
  logic                                   drain_hold;
  logic                                   drain_alone;
  logic         [               TX_W-1:0] drain_tx;
  logic         [             LOOP_W-1:0] drain_loop;
  logic         [            BLOCK_W-1:0] drain_last_block;
  logic         [            BLOCK_W-1:0] drain_block;
  logic         [               RX_W-1:0] drain_rx;
  logic                                   unit_start;
  logic                                   beat_start;
  logic                                   word_go;
  logic                                   read_go;
  logic                                   read_last;
  logic                                   read_q;
  logic                                   read_bfp_q;
  logic         [            BLOCK_W-1:0] read_block_q;
  logic                                   read_last_rx_q;
  logic         [         BEAT_IDX_W-1:0] read_part_q;
  logic         [        BANK_ADDR_W-1:0] bank_raddr;
  logic         [      CUBE_SAMPLE_W-1:0] bank_rdata       [2];
  logic         [  AXI_DATA_W-PAIR_W-1:0] beat_q;
  logic         [         AXI_DATA_W-1:0] beat_next;
  logic         [         DATA_CNT_W-1:0] beats_reserved;
  logic                                   beat_push;

  // BFP packer
  logic                                   pack_issue;
  logic                                   pack_room;
  logic                                   pack_busy;
  logic                                   pack_beat_push;
  logic         [         AXI_DATA_W-1:0] pack_beat_data;
  logic                                   pack_beat_last;
  logic                                   pack_unit_push;
  mrs_mreq_t                              pack_req;
  logic                                   beat_room;

  // Request, data and order queues
  mrs_mreq_t                              word_req;
  mrs_mreq_t                              req_in;
  logic                                   word_unit;
  logic                                   unit_push;
  logic                                   unit_slot;
  logic                                   req_in_ready;
  logic         [$clog2(REQ_DEPTH+1)-1:0] req_count;
  logic                                   data_in_ready;
  logic         [         DATA_CNT_W-1:0] data_count;
  logic         [           AXI_DATA_W:0] data_out;
  logic                                   order_in_ready;
  logic                                   order_valid;
  logic                                   order_slot;
  logic         [        ORDER_CNT_W-1:0] order_count;
  logic         [        ORDER_CNT_W-1:0] outstanding      [2];
  logic         [                    1:0] end_pending;
  logic         [                    1:0] end_aborted_q;
  logic                                   response;
  logic         [                    1:0] finish;
  logic                                   unused_status;

  assign unused_status = ^{job_count, req_count, order_count, data_in_ready, rc_wr.rsp_tag};

  // Place each bin: bank by bin parity, row by receiver and bin pair
  assign bin_pair = {<<{out_pos[SAMP_IDX_W-2:0]}};
  assign bank_waddr = {write_half, out_rx, bin_pair};
  assign bank_we[0] = en && out_valid && out_keep && !out_pos[SAMP_IDX_W-1];
  assign bank_we[1] = en && out_valid && out_keep && out_pos[SAMP_IDX_W-1];

  // Hold the transform at a chirp start until its half is drained, and at a
  // chirp end until the job queue has room
  assign chirp_start = out_valid && (out_pos == '0) && (out_rx == '0);
  assign chirp_done = out_valid && (out_pos == '1) && (out_rx == RX_W'(N_RX - 1));
  assign out_accept = !(chirp_start && half_busy[write_half]) && !(chirp_done && !job_in_ready);
  assign chirp_push = en && chirp_done;

  // A frame end waits behind a chirp push in the same cycle
  assign end_ready = job_in_ready && !chirp_push;
  assign end_push = end_valid && end_ready;

  always_comb begin
    job_in         = '0;
    job_in.half    = write_half;
    job_in.slot    = out_slot;
    job_in.tx      = out_tx;
    job_in.loop    = out_loop;
    job_in.n_range = out_n_range;
    job_in.bfp     = out_bfp;
    job_in.alone   = !out_tx[0] && ((out_tx + 1'b1) == out_n_tx);
    job_in.hold    = !out_tx[0] && !job_in.alone;
    job_in.kind    = JOB_CHIRP;
    if (!chirp_push) begin
      job_in.kind    = JOB_END;
      job_in.slot    = end_slot;
      job_in.aborted = end_aborted;
    end
  end

  assign job_in_valid = chirp_push || end_push;

  // Alternate halves by chirp
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_half <= 1'b0;
    end else if (chirp_push) begin
      write_half <= !write_half;
    end
  end

  mrs_fifo #(
    .WIDTH($bits(job_t)),
    .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (job_in_valid),
    .in_ready (job_in_ready),
    .in_data  (job_in),
    .out_valid(job_valid),
    .out_ready(job_pop),
    .out_data (job),
    .count    (job_count)
  );

  // Chirp buffer banks, even and odd bins
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    mrs_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(CUBE_SAMPLE_W)
    ) u_ram (
      .clk  (clk),
      .we   (bank_we[bank]),
      .waddr(bank_waddr),
      .wdata(out_sample),
      .re   (read_go),
      .raddr(bank_raddr),
      .rdata(bank_rdata[bank])
    );
  end

  // Start a unit only with room for its request, and a beat only with room
  // for the beat in the data queue
  assign beat_start = (drain_rx[BEAT_IDX_W-1:0] == '0);
  assign unit_start = beat_start && (drain_rx == '0);
  assign beat_room = (DATA_CNT_W'(data_count) + beats_reserved) < DATA_CNT_W'(DATA_DEPTH);
  assign word_go = (!beat_start || beat_room) && (!unit_start || (req_in_ready && order_in_ready));
  assign read_go = (drain_state == DRAIN_UNITS) && (drain_bfp ? pack_room : word_go);
  assign read_last = (drain_rx == RX_W'(N_RX - 1)) && (drain_block == drain_last_block);
  assign bank_raddr = {drain_half, drain_rx, drain_block};

  // Start a 16-bit chirp or a frame end only once the packer is empty, so
  // that beats and requests stay in chirp order and a frame is not finished
  // before its last units are issued
  assign job_pop = (drain_state == DRAIN_IDLE) && job_valid
                && (((job.kind == JOB_CHIRP) && job.bfp) || !pack_busy);

  // Walk the kept bin pairs of a chirp, receivers innermost
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_state <= DRAIN_IDLE;
      drain_rx    <= '0;
      drain_block <= '0;
    end else begin
      unique case (drain_state)
        DRAIN_IDLE: begin
          drain_rx    <= '0;
          drain_block <= '0;
          if (job_pop && (job.kind == JOB_CHIRP)) begin
            drain_state <= DRAIN_UNITS;
          end
        end
        DRAIN_UNITS: begin
          if (read_go) begin
            drain_rx <= drain_rx + 1'b1;
            if (drain_rx == RX_W'(N_RX - 1)) begin
              drain_block <= drain_block + 1'b1;
            end
            if (read_last) begin
              drain_state <= DRAIN_IDLE;
            end
          end
        end
        default: drain_state <= DRAIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_pop) begin
      drain_half       <= job.half;
      drain_slot       <= job.slot;
      drain_bfp        <= job.bfp;
      drain_hold       <= job.hold;
      drain_alone      <= job.alone;
      drain_tx         <= job.tx;
      drain_loop       <= job.loop;
      drain_last_block <= BLOCK_W'(job.n_range[8:1] - 1'b1);
    end
  end

  // Mark halves busy from chirp end until their last read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_busy <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (chirp_push && (write_half == 1'(h))) begin
          half_busy[h] <= 1'b1;
        end else if (read_go && read_last && (drain_half == 1'(h))) begin
          half_busy[h] <= 1'b0;
        end
      end
    end
  end

  // Gather four receivers into one beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_go;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      read_part_q    <= drain_rx[BEAT_IDX_W-1:0];
      read_last_rx_q <= (drain_rx == RX_W'(N_RX - 1));
      read_bfp_q     <= drain_bfp;
      read_block_q   <= drain_block;
    end
  end

  assign beat_next = {bank_rdata[1], bank_rdata[0], beat_q};
  assign beat_push = read_q && !read_bfp_q && (read_part_q == '1);

  always_ff @(posedge clk) begin
    if (read_q && !read_bfp_q) begin
      beat_q <= beat_next[AXI_DATA_W-1:PAIR_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beats_reserved <= '0;
    end else begin
      beats_reserved <= beats_reserved + DATA_CNT_W'(read_go && beat_start && !drain_bfp)
                      - DATA_CNT_W'(beat_push);
    end
  end

  // Encode BFP chirps and pair their blocks into units. The drain fields
  // change only at a job pop, after the last data of the previous job has
  // left the read register.
  assign pack_issue = read_go && drain_bfp;

  mrs_range_fft_pack u_pack (
    .clk        (clk),
    .rst_n      (rst_n),
    .issue      (pack_issue),
    .issue_first(drain_rx == '0),
    .issue_room (pack_room),
    .busy       (pack_busy),
    .in_valid   (read_q && read_bfp_q),
    .in_even    (mrs_cplx16_t'(bank_rdata[0])),
    .in_odd     (mrs_cplx16_t'(bank_rdata[1])),
    .in_slot    (drain_slot),
    .in_block   (read_block_q),
    .in_pair    (drain_tx >> 1),
    .in_loop    (drain_loop),
    .in_hold    (drain_hold),
    .in_alone   (drain_alone),
    .beat_room  (beat_room),
    .unit_room  (req_in_ready && order_in_ready),
    .beat_push  (pack_beat_push),
    .beat_data  (pack_beat_data),
    .beat_last  (pack_beat_last),
    .unit_push  (pack_unit_push),
    .unit_req   (pack_req)
  );

  mrs_fifo #(
    .WIDTH(AXI_DATA_W + 1),
    .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (beat_push || pack_beat_push),
    .in_ready (data_in_ready),
    .in_data  (pack_beat_push ? {pack_beat_last, pack_beat_data} : {read_last_rx_q, beat_next}),
    .out_valid(rc_wr.data_valid),
    .out_ready(rc_wr.data_ready),
    .out_data (data_out),
    .count    (data_count)
  );

  assign rc_wr.data      = data_out[AXI_DATA_W-1:0];
  assign rc_wr.data_last = data_out[AXI_DATA_W];

  // One request per unit, from the drain or the packer
  always_comb begin
    word_req       = '0;
    word_req.slot  = drain_slot;
    word_req.block = drain_block;
    word_req.tx    = drain_tx;
    word_req.loop  = drain_loop;
  end

  assign word_unit = read_go && unit_start && !drain_bfp;
  assign unit_push = word_unit || pack_unit_push;
  assign req_in    = pack_unit_push ? pack_req : word_req;
  assign unit_slot = req_in.slot;

  mrs_fifo #(
    .WIDTH($bits(mrs_mreq_t)),
    .DEPTH(REQ_DEPTH)
  ) u_req_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (unit_push),
    .in_ready (req_in_ready),
    .in_data  (req_in),
    .out_valid(rc_wr.req_valid),
    .out_ready(rc_wr.req_ready),
    .out_data (rc_wr.req),
    .count    (req_count)
  );

  // Slots of unanswered units in issue order; responses return in that order
  assign response = rc_wr.rsp_valid && order_valid;

  mrs_fifo #(
    .WIDTH(1),
    .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (unit_push),
    .in_ready (order_in_ready),
    .in_data  (unit_slot),
    .out_valid(order_valid),
    .out_ready(rc_wr.rsp_valid),
    .out_data (order_slot),
    .count    (order_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding[0] <= '0;
      outstanding[1] <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        outstanding[s] <= outstanding[s]
                        + ORDER_CNT_W'(unit_push && (unit_slot == 1'(s)))
                        - ORDER_CNT_W'(response && (order_slot == 1'(s)));
      end
    end
  end

  // Report write errors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_error      <= 1'b0;
      write_error_slot <= 1'b0;
    end else begin
      write_error      <= response && rc_wr.rsp_error;
      write_error_slot <= order_slot;
    end
  end

  // Finish a frame once its end has been drained and its writes answered
  assign finish[0] = end_pending[0] && (outstanding[0] == '0);
  assign finish[1] = end_pending[1] && (outstanding[1] == '0) && !finish[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_pending   <= '0;
      end_aborted_q <= '0;
      done          <= 1'b0;
      done_slot     <= 1'b0;
      done_aborted  <= 1'b0;
    end else begin
      done         <= finish[0] || finish[1];
      done_slot    <= finish[1];
      done_aborted <= finish[1] ? end_aborted_q[1] : end_aborted_q[0];
      for (int s = 0; s < 2; s++) begin
        if (job_pop && (job.kind == JOB_END) && (job.slot == 1'(s))) begin
          end_pending[s]   <= 1'b1;
          end_aborted_q[s] <= job.aborted;
        end else if (finish[s]) begin
          end_pending[s] <= 1'b0;
        end
      end
    end
  end

endmodule
