// Ingest line conditioning

module mrs_ingest_cond
  import mrs_pkg::*;
  import mrs_ingest_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Jobs from the capture side
  input  logic                  job_valid,
  output logic                  job_ready,
  input  job_t                  job,
  input  logic [N_SAMP_MAX-1:0] line_flags   [2],
  output logic                  release_valid,
  output logic                  release_half,

  // Line buffer read port
  output logic                   buf_re,
  output logic [ BUF_ADDR_W-1:0] buf_raddr,
  input  logic [AXIS_DATA_W-1:0] buf_rdata,

  // Conditioned samples
  mrs_hs_if.source smp,

  // Events
  output logic evt_interference,
  output logic evt_line_done
);

  localparam int unsigned PREP_STAGES = 3;
  localparam int unsigned LINE_DEPTH = 4;
  localparam int unsigned LINE_CNT_W = $clog2(LINE_DEPTH + 1);
  localparam int unsigned PREP_CNT_W = 2;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned SPLIT = 12;
  localparam int unsigned HIGH_W = SUM_W - SPLIT;
  localparam int unsigned HIGH_P_W = HIGH_W + RECIP_W + 1;
  localparam int unsigned LOW_P_W = SPLIT + RECIP_W + 2;
  localparam int unsigned JOIN_W = HIGH_P_W + 2;
  localparam int unsigned REST_BITS = RECIP_W - SPLIT;
  localparam int unsigned DIFF_W = MEAN_W + 1;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned TAPER_P_W = COND_W + WEIGHT_W + 1;
  localparam int unsigned WINDOW = 16;
  localparam int unsigned DIST_W = $clog2(WINDOW + 1);
  localparam logic [DIST_W-1:0] FAR = DIST_W'(WINDOW);

  typedef enum logic [1:0] {
    RD_IDLE = 2'd0,
    RD_LINE = 2'd1,
    RD_MARK = 2'd2
  } read_state_e;

  // Item in the read pipeline: a sample or a frame-end marker
  typedef struct packed {
    logic                  marker;
    logic                  aborted;
    logic                  odd;
    logic [SAMP_IDX_W-1:0] index;
    logic                  line_last;
    logic [RX_W-1:0]       rx;
    logic [TX_W-1:0]       tx;
    logic [LOOP_W-1:0]     loop;
    logic                  slot;
    logic                  zero;
    logic                  taper;
  } item_t;

  // Mean pipeline
  logic                         prep_valid        [PREP_STAGES];
  job_t                         prep_job          [PREP_STAGES];
  logic signed [  HIGH_P_W-1:0] high_i;
  logic signed [  HIGH_P_W-1:0] high_q;
  logic signed [   LOW_P_W-1:0] low_i;
  logic signed [   LOW_P_W-1:0] low_q;
  logic signed [    JOIN_W-1:0] join_i;
  logic signed [    JOIN_W-1:0] join_q;
  line_t                        line_in;
  logic        [PREP_CNT_W-1:0] prep_count;
  logic                         line_valid;
  logic                         line_pop;
  line_t                        line_next;
  logic        [LINE_CNT_W-1:0] line_count;
  logic                         unused_line_ready;

  // Reader
  read_state_e                  read_state;
  line_t                        line_q;
  logic        [SAMP_IDX_W-1:0] sample_index;
  logic        [           8:0] remaining;
  logic        [N_SAMP_MAX-1:0] flag_window;
  logic        [    DIST_W-1:0] back_distance;
  logic        [    DIST_W-1:0] ahead_distance;
  logic        [    DIST_W-1:0] distance;
  logic        [    WINDOW-1:1] ahead_flags;
  logic                         credit;
  logic                         issue;
  logic                         issue_sample;
  logic                         issue_marker;
  logic                         line_end;
  logic                         take_line;
  logic                         next_marker;
  logic        [ OUT_CNT_W-1:0] in_flight;
  logic        [ OUT_CNT_W-1:0] out_count;
  logic                         out_push;
  logic                         unused_out_ready;

  // Read pipeline stages
  logic                         s1_valid;
  item_t                        s1_item;
  logic signed [    MEAN_W-1:0] s1_mean_i;
  logic signed [    MEAN_W-1:0] s1_mean_q;
  logic        [   TAPER_W-1:0] s1_taper_len;
  logic        [   TAPER_W-1:0] s1_distance;
  logic                         s2_valid;
  item_t                        s2_item;
  logic signed [    DIFF_W-1:0] s2_diff_i;
  logic signed [    DIFF_W-1:0] s2_diff_q;
  logic        [  WEIGHT_W-1:0] s2_weight;
  logic                         s3_valid;
  item_t                        s3_item;
  logic signed [    COND_W-1:0] s3_u_i;
  logic signed [    COND_W-1:0] s3_u_q;
  logic        [  WEIGHT_W-1:0] s3_weight;
  logic                         s4_valid;
  item_t                        s4_item;
  logic signed [    COND_W-1:0] s4_u_i;
  logic signed [    COND_W-1:0] s4_u_q;
  logic signed [ TAPER_P_W-1:0] s4_prod_i;
  logic signed [ TAPER_P_W-1:0] s4_prod_q;
  mrs_cplx16_t                  selected;
  logic        [  WEIGHT_W-1:0] weight;
  logic signed [    COND_W-1:0] sat_i;
  logic signed [    COND_W-1:0] sat_q;
  mrs_smp_t                     out_item;
  mrs_smp_t                     out_head;
  logic                         unused_fields;

  // Take a job when the line queue has room for everything in the pipeline
  assign prep_count = PREP_CNT_W'(prep_valid[0]) + PREP_CNT_W'(prep_valid[1])
                    + PREP_CNT_W'(prep_valid[2]);
  assign job_ready = (LINE_CNT_W'(line_count) + LINE_CNT_W'(prep_count)) < LINE_CNT_W'(LINE_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PREP_STAGES; p++) begin
        prep_valid[p] <= 1'b0;
      end
    end else begin
      prep_valid[0] <= job_valid && job_ready;
      for (int p = 1; p < PREP_STAGES; p++) begin
        prep_valid[p] <= prep_valid[p-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    prep_job[0] <= job;
    for (int p = 1; p < PREP_STAGES; p++) begin
      prep_job[p] <= prep_job[p-1];
    end
  end

  // Multiply the line sum by the reciprocal in two halves, then join and round
  always_ff @(posedge clk) begin
    high_i <= $signed(prep_job[0].sum_i[SUM_W-1:SPLIT]) * $signed({1'b0, prep_job[0].recip});
    high_q <= $signed(prep_job[0].sum_q[SUM_W-1:SPLIT]) * $signed({1'b0, prep_job[0].recip});
    low_i  <= $signed({1'b0, prep_job[0].sum_i[SPLIT-1:0]}) * $signed({1'b0, prep_job[0].recip});
    low_q  <= $signed({1'b0, prep_job[0].sum_q[SPLIT-1:0]}) * $signed({1'b0, prep_job[0].recip});
  end

  // The low product bits below SPLIT cannot reach the rounded mean, because
  // the rounding half sits above them
  always_ff @(posedge clk) begin
    join_i <= JOIN_W'(high_i) + JOIN_W'(low_i >>> SPLIT);
    join_q <= JOIN_W'(high_q) + JOIN_W'(low_q >>> SPLIT);
  end

  always_comb begin
    line_in.job    = prep_job[2];
    line_in.mean_i = MEAN_W'((join_i + JOIN_W'(2 ** (REST_BITS - 1))) >>> REST_BITS);
    line_in.mean_q = MEAN_W'((join_q + JOIN_W'(2 ** (REST_BITS - 1))) >>> REST_BITS);
  end

  mrs_fifo #(
    .WIDTH($bits(line_t)),
    .DEPTH(LINE_DEPTH)
  ) u_line_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (prep_valid[2]),
    .in_ready (unused_line_ready),
    .in_data  (line_in),
    .out_valid(line_valid),
    .out_ready(line_pop),
    .out_data (line_next),
    .count    (line_count)
  );

  // Issue one item per cycle while the output queue has room for every item
  // in flight
  assign credit = (OUT_CNT_W'(out_count) + in_flight) < OUT_CNT_W'(OUT_DEPTH);
  assign issue_sample = (read_state == RD_LINE) && credit;
  assign issue_marker = (read_state == RD_MARK) && credit;
  assign issue = issue_sample || issue_marker;
  assign line_end = issue_sample && (remaining == 9'd1);
  assign next_marker = line_end && line_q.job.frame_last;

  // Take the next line when idle, or right after the last sample of a line
  assign take_line = line_valid && ((read_state == RD_IDLE) || (line_end && !next_marker)
                                    || issue_marker);
  assign line_pop = take_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_state <= RD_IDLE;
    end else begin
      unique case (read_state)
        RD_IDLE: begin
          if (take_line) begin
            read_state <= (line_next.job.kind == JOB_END) ? RD_MARK : RD_LINE;
          end
        end
        RD_LINE: begin
          if (next_marker) begin
            read_state <= RD_MARK;
          end else if (line_end) begin
            if (take_line) begin
              read_state <= (line_next.job.kind == JOB_END) ? RD_MARK : RD_LINE;
            end else begin
              read_state <= RD_IDLE;
            end
          end
        end
        RD_MARK: begin
          if (issue_marker) begin
            if (take_line) begin
              read_state <= (line_next.job.kind == JOB_END) ? RD_MARK : RD_LINE;
            end else begin
              read_state <= RD_IDLE;
            end
          end
        end
        default: read_state <= RD_IDLE;
      endcase
    end
  end

  // A line-end marker follows the last line of a frame
  always_ff @(posedge clk) begin
    if (take_line) begin
      line_q <= line_next;
    end else if (next_marker) begin
      line_q.job.aborted <= 1'b0;
    end
  end

  // Sample position and distance to zeroed samples on either side
  always_ff @(posedge clk) begin
    if (take_line) begin
      sample_index  <= '0;
      remaining     <= line_next.job.n_samp;
      flag_window   <= line_flags[line_next.job.half];
      back_distance <= FAR;
    end else if (issue_sample) begin
      sample_index <= sample_index + 1'b1;
      remaining <= remaining - 1'b1;
      flag_window <= flag_window >> 1;
      back_distance <= flag_window[0] ? DIST_W'(1)
                                      : ((back_distance == FAR) ? FAR : back_distance + 1'b1);
    end
  end

  // Look ahead no further than the end of the line
  always_comb begin
    for (int k = 1; k < WINDOW; k++) begin
      ahead_flags[k] = flag_window[k] && (9'(k) < remaining);
    end
  end

  always_comb begin
    ahead_distance = FAR;
    for (int k = WINDOW - 1; k >= 1; k--) begin
      if (ahead_flags[k]) begin
        ahead_distance = DIST_W'(k);
      end
    end
  end

  assign distance = (back_distance < ahead_distance) ? back_distance : ahead_distance;

  // Read a buffer word for every even sample
  assign buf_re    = issue_sample && !sample_index[0];
  assign buf_raddr = {line_q.job.half, sample_index[SAMP_IDX_W-1:1]};

  assign release_valid = line_end;
  assign release_half  = line_q.job.half;

  // Stage 1: what to do with the sample
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    s1_item.marker    <= issue_marker;
    s1_item.aborted   <= line_q.job.aborted;
    s1_item.odd       <= sample_index[0];
    s1_item.index     <= sample_index;
    s1_item.line_last <= (remaining == 9'd1);
    s1_item.rx        <= line_q.job.rx;
    s1_item.tx        <= line_q.job.tx;
    s1_item.loop      <= line_q.job.loop;
    s1_item.slot      <= line_q.job.slot;
    s1_item.zero      <= flag_window[0];
    s1_item.taper     <= !flag_window[0] && (distance <= DIST_W'(line_q.job.taper));
    s1_mean_i         <= line_q.mean_i;
    s1_mean_q         <= line_q.mean_q;
    s1_taper_len      <= line_q.job.taper;
    s1_distance       <= distance[TAPER_W-1:0];
  end

  // Stage 2: subtract the mean, look up the taper weight
  assign selected = s1_item.odd ? buf_rdata[AXIS_DATA_W-1:2*SAMPLE_W] : buf_rdata[2*SAMPLE_W-1:0];

  mrs_ingest_taper_rom u_taper_rom (
    .taper   (s1_taper_len),
    .distance(s1_distance),
    .weight  (weight)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    s2_item   <= s1_item;
    s2_diff_i <= DIFF_W'(selected.i) - DIFF_W'(s1_mean_i);
    s2_diff_q <= DIFF_W'(selected.q) - DIFF_W'(s1_mean_q);
    s2_weight <= weight;
  end

  // Stage 3: saturate to one bit above the sample, which only a reciprocal
  // larger than that of the line length can reach
  mrs_ingest_sat #(
    .IN_W (DIFF_W),
    .OUT_W(COND_W)
  ) u_sat_i (
    .in_value (s2_diff_i),
    .out_value(sat_i)
  );

  mrs_ingest_sat #(
    .IN_W (DIFF_W),
    .OUT_W(COND_W)
  ) u_sat_q (
    .in_value (s2_diff_q),
    .out_value(sat_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s3_item   <= s2_item;
    s3_u_i    <= sat_i;
    s3_u_q    <= sat_q;
    s3_weight <= s2_weight;
  end

  // Stage 4: taper product
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s4_item   <= s3_item;
    s4_u_i    <= s3_u_i;
    s4_u_q    <= s3_u_q;
    s4_prod_i <= TAPER_P_W'(s3_u_i) * $signed({1'b0, s3_weight});
    s4_prod_q <= TAPER_P_W'(s3_u_q) * $signed({1'b0, s3_weight});
  end

  // Pick zero, tapered or plain value
  always_comb begin
    out_item           = '0;
    out_item.index     = s4_item.index;
    out_item.rx        = s4_item.rx;
    out_item.tx        = s4_item.tx;
    out_item.loop      = s4_item.loop;
    out_item.slot      = s4_item.slot;
    out_item.line_last = s4_item.line_last && !s4_item.marker;
    out_item.frame_end = s4_item.marker;
    out_item.aborted   = s4_item.marker && s4_item.aborted;
    if (s4_item.marker) begin
      out_item.index = '0;
      out_item.rx    = '0;
      out_item.tx    = '0;
      out_item.loop  = '0;
    end else if (s4_item.zero) begin
      out_item.sample = '0;
    end else if (s4_item.taper) begin
      out_item.sample.i = COND_W'((s4_prod_i + TAPER_P_W'(2 ** (WEIGHT_W - 1))) >>> WEIGHT_W);
      out_item.sample.q = COND_W'((s4_prod_q + TAPER_P_W'(2 ** (WEIGHT_W - 1))) >>> WEIGHT_W);
    end else begin
      out_item.sample.i = s4_u_i;
      out_item.sample.q = s4_u_q;
    end
  end

  assign out_push = s4_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + OUT_CNT_W'(issue) - OUT_CNT_W'(out_push);
    end
  end

  mrs_fifo #(
    .WIDTH($bits(mrs_smp_t)),
    .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (out_push),
    .in_ready (unused_out_ready),
    .in_data  (out_item),
    .out_valid(smp.valid),
    .out_ready(smp.ready),
    .out_data (smp.data),
    .count    (out_count)
  );

  assign out_head = mrs_smp_t'(smp.data);
  assign unused_fields = ^{s4_item.odd, out_head.sample, out_head.index, out_head.rx, out_head.tx,
                           out_head.loop, out_head.slot, out_head.frame_end, out_head.aborted};

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_interference <= 1'b0;
      evt_line_done    <= 1'b0;
    end else begin
      evt_interference <= s1_valid && !s1_item.marker && s1_item.zero;
      evt_line_done    <= smp.valid && smp.ready && out_head.line_last;
    end
  end

endmodule
