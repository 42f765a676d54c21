// Ingest stream checks and line capture

module mrs_ingest_rx
  import mrs_pkg::*;
  import mrs_ingest_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Beat at the head of the input slice
  input  logic                   beat_valid,
  output logic                   beat_ready,
  input  logic [AXIS_DATA_W-1:0] beat_data,
  input  logic [AXIS_USER_W-1:0] beat_user,
  input  logic                   beat_last,

  mrs_cfg_if.unit   cfg,
  mrs_acq_if.ingest acq,

  // Input owner and start of a generated frame
  output logic generator_owns,
  output logic generator_owns_next,
  output logic gen_start,
  output logic gen_slot,

  // Tone generator
  output logic           tone_req_valid,
  output mrs_tone_req_t  tone_req,
  input  logic           tone_sum_valid,
  input  mrs_tone_pair_t tone_sum,

  // Line buffer write port and interference flags
  output logic                   buf_we,
  output logic [ BUF_ADDR_W-1:0] buf_waddr,
  output logic [AXIS_DATA_W-1:0] buf_wdata,
  output logic [ N_SAMP_MAX-1:0] line_flags[2],

  // Jobs for the conditioning side, and halves it has read
  output logic job_valid,
  input  logic job_ready,
  output job_t job,
  input  logic release_valid,
  input  logic release_half,

  // Events
  output logic            evt_discard,
  output logic            evt_stall,
  output logic            evt_line_abort,
  output logic            evt_line_abort_slot,
  output logic [N_RX-1:0] evt_clip
);

  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_CNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned POWER_W = 2 * SAMPLE_W;
  localparam int unsigned PAIR_SUM_W = SAMPLE_W + 1;

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_LOAD  = 2'd1,
    ST_FRAME = 2'd2
  } state_e;

  mrs_tuser_t                    user;
  state_e                        state;
  logic                          slot_q;
  logic                          generated_q;
  logic                          tone_q;
  logic                          gen_start_q;
  logic        [       TX_W-1:0] last_tx;
  logic        [     LOOP_W-1:0] last_loop;
  logic        [ BEAT_IDX_W-1:0] last_beat;
  logic        [       RX_W-1:0] exp_rx;
  logic        [       TX_W-1:0] exp_tx;
  logic        [     LOOP_W-1:0] exp_loop;
  logic        [ BEAT_IDX_W-1:0] beat_index;
  logic                          first_beat;
  logic                          write_half;
  logic        [            1:0] half_busy;
  logic        [  JOB_CNT_W-1:0] job_count;
  logic        [  JOB_CNT_W-1:0] jobs_pending;

  logic                          waiting;
  logic                          gen_request;
  logic                          tags_match;
  logic                          at_last_beat;
  logic                          job_room;
  logic                          line_room;
  logic                          frame_start_abort;
  logic                          bad_beat;
  logic                          keep_beat;
  logic                          accept;
  logic                          line_done;
  logic                          frame_done;
  logic                          abort;
  logic                          discard;
  logic                          judged;
  logic                          direct_valid;
  entry_t                        judge_entry;
  logic                          inject_in_valid;
  logic                          inject_valid;
  entry_t                        inject_entry;
  logic        [AXIS_DATA_W-1:0] inject_data;
  logic                          inject_busy;
  entry_t                        next_entry;
  logic        [AXIS_DATA_W-1:0] next_data;

  entry_t                        stage_a;
  entry_t                        stage_b;
  entry_t                        stage_c;
  entry_t                        stage_d;
  logic        [AXIS_DATA_W-1:0] data_a;

  // Stage B and C values
  logic signed [ PAIR_SUM_W-1:0] pair_i_b;
  logic signed [ PAIR_SUM_W-1:0] pair_q_b;
  logic        [    POWER_W-1:0] square_b          [4];
  logic                          clip_b;
  logic signed [      SUM_W-1:0] sum_i_c;
  logic signed [      SUM_W-1:0] sum_q_c;
  logic        [    POWER_W-1:0] power_c           [2];
  logic                          clip_c;
  logic        [            1:0] flag_d;
  logic signed [      SUM_W-1:0] sum_i_d;
  logic signed [      SUM_W-1:0] sum_q_d;
  logic                          clip_d;
  job_t                          job_in;
  logic                          job_push;
  logic                          unused_job_ready;
  logic                          unused_fields;

  assign user = mrs_tuser_t'(beat_user);

  // Judge the beat against the expected line. A pending self-test request
  // takes the place of a stream frame start that waits for admission
  assign waiting = cfg.configured && (state == ST_IDLE) && beat_valid && user.frame_start;
  assign gen_request = cfg.configured && (state == ST_IDLE) && acq.gen_pending;
  assign tags_match = (user.rx == exp_rx) && (user.tx == exp_tx) && (user.loop == exp_loop);
  assign at_last_beat = (beat_index == last_beat);
  assign job_room = (job_count + jobs_pending) < JOB_CNT_W'(JOB_DEPTH);
  assign line_room = (beat_index != '0) || !half_busy[write_half];

  assign frame_start_abort = (state == ST_FRAME) && beat_valid && user.frame_start && !first_beat;
  assign bad_beat          = (state == ST_FRAME) && beat_valid && !frame_start_abort
                          && (!tags_match || (beat_last != at_last_beat));
  assign keep_beat = (state == ST_FRAME) && beat_valid && !frame_start_abort && !bad_beat;

  // Ready: discard before the first commit and outside frames, hold a frame
  // start until admission, and wait for line buffer and job room in a frame
  always_comb begin
    if (!rst_n) begin
      beat_ready = 1'b0;
    end else if (!cfg.configured) begin
      beat_ready = 1'b1;
    end else begin
      unique case (state)
        ST_IDLE: beat_ready = !(beat_valid && user.frame_start);
        ST_LOAD: beat_ready = 1'b0;
        ST_FRAME: begin
          if (frame_start_abort) begin
            beat_ready = 1'b0;
          end else if (bad_beat) begin
            beat_ready = job_room;
          end else begin
            beat_ready = line_room && (!at_last_beat || job_room);
          end
        end
        default: beat_ready = 1'b0;
      endcase
    end
  end

  assign accept = beat_valid && beat_ready;
  assign line_done = keep_beat && accept && at_last_beat;
  assign frame_done = line_done && (exp_rx == RX_W'(N_RX - 1)) && (exp_tx == last_tx)
                   && (exp_loop == last_loop);
  assign abort = (frame_start_abort && job_room) || (bad_beat && accept);
  assign discard = accept && (!cfg.configured || (state == ST_IDLE) || bad_beat);

  assign acq.req = waiting || gen_request;
  assign acq.req_generated = gen_request;

  // Frame state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      slot_q      <= 1'b0;
      generated_q <= 1'b0;
      first_beat  <= 1'b0;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (acq.req && acq.grant) begin
            state       <= ST_LOAD;
            slot_q      <= acq.slot;
            generated_q <= acq.req_generated;
          end
        end

        // Wait for the tone path to empty, so that the first beats of a frame
        // with the tone off never overtake the last ones of a frame with it on
        ST_LOAD: begin
          if (!inject_busy) begin
            state      <= ST_FRAME;
            first_beat <= 1'b1;
          end
        end
        ST_FRAME: begin
          if (abort || frame_done) begin
            state <= ST_IDLE;
          end
          if (keep_beat && accept) begin
            first_beat <= 1'b0;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // Frame geometry from the slot context, which holds the frame's settings
  // from the cycle after admission
  always_ff @(posedge clk) begin
    if (state == ST_LOAD) begin
      last_tx   <= TX_W'(cfg.ctx[slot_q].n_tx - 1'b1);
      last_loop <= LOOP_W'(cfg.ctx[slot_q].n_loop - 1'b1);
      last_beat <= BEAT_IDX_W'(cfg.ctx[slot_q].n_samp[8:1] - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tone_q <= 1'b0;
    end else if (state == ST_LOAD) begin
      tone_q <= cfg.ctx[slot_q].tone_add || cfg.ctx[slot_q].generated;
    end
  end

  // Input owner: the generator, from the grant of a generated frame until its
  // last line has been judged or it aborts
  assign generator_owns = generated_q && (state != ST_IDLE);

  always_comb begin
    if (!rst_n) begin
      generator_owns_next = 1'b0;
    end else begin
      unique case (state)
        ST_IDLE:  generator_owns_next = acq.req && acq.grant && acq.req_generated;
        ST_LOAD:  generator_owns_next = generated_q;
        ST_FRAME: generator_owns_next = generated_q && !(abort || frame_done);
        default:  generator_owns_next = 1'b0;
      endcase
    end
  end

  // Start the generator in the cycle after the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_start_q <= 1'b0;
    end else begin
      gen_start_q <= (state == ST_IDLE) && acq.req && acq.grant && acq.req_generated;
    end
  end

  assign gen_start = gen_start_q;
  assign gen_slot  = slot_q;

  // Expected line and beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_rx     <= '0;
      exp_tx     <= '0;
      exp_loop   <= '0;
      beat_index <= '0;
    end else if (state == ST_LOAD) begin
      exp_rx     <= '0;
      exp_tx     <= '0;
      exp_loop   <= '0;
      beat_index <= '0;
    end else if (keep_beat && accept) begin
      if (at_last_beat) begin
        beat_index <= '0;
        exp_rx     <= exp_rx + 1'b1;
        if (exp_rx == RX_W'(N_RX - 1)) begin
          if (exp_tx == last_tx) begin
            exp_tx   <= '0;
            exp_loop <= exp_loop + 1'b1;
          end else begin
            exp_tx <= exp_tx + 1'b1;
          end
        end
      end else begin
        beat_index <= beat_index + 1'b1;
      end
    end
  end

  // Alternate line buffer halves; a half stays busy until it has been read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_half <= 1'b0;
      half_busy  <= '0;
    end else begin
      if (line_done) begin
        write_half <= !write_half;
      end
      for (int h = 0; h < 2; h++) begin
        if (line_done && (write_half == 1'(h))) begin
          half_busy[h] <= 1'b1;
        end else if (release_valid && (release_half == 1'(h))) begin
          half_busy[h] <= 1'b0;
        end
      end
    end
  end

  // Judged beat or abort marker
  assign judged = (keep_beat && accept) || abort;

  always_comb begin
    judge_entry            = '0;
    judge_entry.valid      = judged;
    judge_entry.is_beat    = !abort;
    judge_entry.half       = write_half;
    judge_entry.index      = beat_index;
    judge_entry.first      = (beat_index == '0);
    judge_entry.last       = at_last_beat;
    judge_entry.frame_last = frame_done;
    judge_entry.rx         = exp_rx;
    judge_entry.tx         = exp_tx;
    judge_entry.loop       = exp_loop;
    judge_entry.slot       = slot_q;
  end

  // Frames with the tone on take the tone path, the others enter stage A directly
  assign direct_valid    = judged && !tone_q;
  assign inject_in_valid = judged && tone_q;

  mrs_ingest_inject u_inject (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (inject_in_valid),
    .in_entry      (judge_entry),
    .in_frame_first(first_beat),
    .in_data       (beat_data),
    .tone_req_valid(tone_req_valid),
    .tone_req      (tone_req),
    .tone_sum_valid(tone_sum_valid),
    .tone_sum      (tone_sum),
    .out_valid     (inject_valid),
    .out_entry     (inject_entry),
    .out_data      (inject_data),
    .busy          (inject_busy)
  );

  assign next_entry = inject_valid ? inject_entry : judge_entry;
  assign next_data  = inject_valid ? inject_data : beat_data;

  // Enter the capture pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_a.valid <= 1'b0;
    end else begin
      stage_a.valid <= direct_valid || inject_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_a.is_beat    <= next_entry.is_beat;
    data_a             <= next_data;
    stage_a.half       <= next_entry.half;
    stage_a.index      <= next_entry.index;
    stage_a.first      <= next_entry.first;
    stage_a.last       <= next_entry.last;
    stage_a.frame_last <= next_entry.frame_last;
    stage_a.rx         <= next_entry.rx;
    stage_a.tx         <= next_entry.tx;
    stage_a.loop       <= next_entry.loop;
    stage_a.slot       <= next_entry.slot;
  end

  // Count jobs on their way to the queue so that each one finds room
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jobs_pending <= '0;
    end else begin
      jobs_pending <= jobs_pending + JOB_CNT_W'(line_done || abort) - JOB_CNT_W'(job_push);
    end
  end

  // Stage B: write the beat, square, add sample pairs, look for clipping
  assign buf_we    = stage_a.valid && stage_a.is_beat;
  assign buf_waddr = {stage_a.half, stage_a.index};
  assign buf_wdata = data_a;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_b.valid <= 1'b0;
    end else begin
      stage_b.valid <= stage_a.valid;
    end
  end

  always_ff @(posedge clk) begin
    mrs_cplx16_t sample[2];
    logic        clip;
    sample[0] = data_a[2*SAMPLE_W-1:0];
    sample[1] = data_a[AXIS_DATA_W-1:2*SAMPLE_W];
    clip = 1'b0;
    for (int s = 0; s < 2; s++) begin
      clip = clip || (sample[s].i == 16'sh8000) || (sample[s].i == 16'sh7fff)
                  || (sample[s].q == 16'sh8000) || (sample[s].q == 16'sh7fff);
    end
    stage_b.is_beat    <= stage_a.is_beat;
    stage_b.half       <= stage_a.half;
    stage_b.index      <= stage_a.index;
    stage_b.first      <= stage_a.first;
    stage_b.last       <= stage_a.last;
    stage_b.frame_last <= stage_a.frame_last;
    stage_b.rx         <= stage_a.rx;
    stage_b.tx         <= stage_a.tx;
    stage_b.loop       <= stage_a.loop;
    stage_b.slot       <= stage_a.slot;
    pair_i_b           <= PAIR_SUM_W'(sample[0].i) + PAIR_SUM_W'(sample[1].i);
    pair_q_b           <= PAIR_SUM_W'(sample[0].q) + PAIR_SUM_W'(sample[1].q);
    square_b[0]        <= POWER_W'(sample[0].i) * POWER_W'(sample[0].i);
    square_b[1]        <= POWER_W'(sample[0].q) * POWER_W'(sample[0].q);
    square_b[2]        <= POWER_W'(sample[1].i) * POWER_W'(sample[1].i);
    square_b[3]        <= POWER_W'(sample[1].q) * POWER_W'(sample[1].q);
    clip_b             <= clip;
  end

  // Stage C: accumulate the line sums and clip flag, add the powers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_c.valid <= 1'b0;
    end else begin
      stage_c.valid <= stage_b.valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_c.is_beat    <= stage_b.is_beat;
    stage_c.half       <= stage_b.half;
    stage_c.index      <= stage_b.index;
    stage_c.first      <= stage_b.first;
    stage_c.last       <= stage_b.last;
    stage_c.frame_last <= stage_b.frame_last;
    stage_c.rx         <= stage_b.rx;
    stage_c.tx         <= stage_b.tx;
    stage_c.loop       <= stage_b.loop;
    stage_c.slot       <= stage_b.slot;
    power_c[0]         <= square_b[0] + square_b[1];
    power_c[1]         <= square_b[2] + square_b[3];
  end

  always_ff @(posedge clk) begin
    if (stage_b.valid && stage_b.is_beat) begin
      sum_i_c <= (stage_b.first ? '0 : sum_i_c) + SUM_W'(pair_i_b);
      sum_q_c <= (stage_b.first ? '0 : sum_q_c) + SUM_W'(pair_q_b);
      clip_c  <= (stage_b.first ? 1'b0 : clip_c) | clip_b;
    end
  end

  // Stage D: flag interference and hand over complete lines and aborts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_d.valid <= 1'b0;
    end else begin
      stage_d.valid <= stage_c.valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_d.is_beat    <= stage_c.is_beat;
    stage_d.half       <= stage_c.half;
    stage_d.index      <= stage_c.index;
    stage_d.first      <= stage_c.first;
    stage_d.last       <= stage_c.last;
    stage_d.frame_last <= stage_c.frame_last;
    stage_d.rx         <= stage_c.rx;
    stage_d.tx         <= stage_c.tx;
    stage_d.loop       <= stage_c.loop;
    stage_d.slot       <= stage_c.slot;
    sum_i_d            <= sum_i_c;
    sum_q_d            <= sum_q_c;
    clip_d             <= clip_c;
    for (int s = 0; s < 2; s++) begin
      flag_d[s] <= cfg.ctx[stage_c.slot].intf_enable
                && (power_c[s] > cfg.ctx[stage_c.slot].intf_threshold);
    end
  end

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      if (stage_d.valid && stage_d.is_beat && (stage_d.half == 1'(h))) begin
        line_flags[h][{stage_d.index, 1'b0}+:2] <= flag_d;
      end
    end
  end

  assign job_push = stage_d.valid && (!stage_d.is_beat || stage_d.last);

  always_comb begin
    job_in            = '0;
    job_in.kind       = stage_d.is_beat ? JOB_LINE : JOB_END;
    job_in.half       = stage_d.half;
    job_in.rx         = stage_d.rx;
    job_in.tx         = stage_d.tx;
    job_in.loop       = stage_d.loop;
    job_in.slot       = stage_d.slot;
    job_in.frame_last = stage_d.frame_last;
    job_in.aborted    = !stage_d.is_beat;
    job_in.sum_i      = sum_i_d;
    job_in.sum_q      = sum_q_d;
    job_in.n_samp     = cfg.ctx[stage_d.slot].n_samp;
    job_in.recip      = cfg.ctx[stage_d.slot].recip_ns;
    job_in.taper      = cfg.ctx[stage_d.slot].intf_taper;
  end

  mrs_fifo #(
    .WIDTH($bits(job_t)),
    .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (job_push),
    .in_ready (unused_job_ready),
    .in_data  (job_in),
    .out_valid(job_valid),
    .out_ready(job_ready),
    .out_data (job),
    .count    (job_count)
  );

  assign unused_fields = ^{stage_d.first, next_entry.valid};

  // Events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_discard         <= 1'b0;
      evt_stall           <= 1'b0;
      evt_line_abort      <= 1'b0;
      evt_line_abort_slot <= 1'b0;
      evt_clip            <= '0;
    end else begin
      evt_discard         <= discard;
      evt_stall           <= acq.req && !acq.grant;
      evt_line_abort      <= abort;
      evt_line_abort_slot <= slot_q;
      evt_clip            <= '0;
      if (job_push && stage_d.is_beat && clip_d) begin
        evt_clip[stage_d.rx] <= 1'b1;
      end
    end
  end

endmodule
