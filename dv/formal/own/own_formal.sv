// Ingest input ownership proof harness

module own_formal
  import mrs_pkg::*;
  import mrs_ingest_pkg::*;
#(
  parameter int unsigned TX_LIMIT    = 2,
  parameter int unsigned LOOP_LIMIT  = 2,
  parameter int unsigned BEATS_LIMIT = 2
) (
  input logic clk,
  input logic reset,

  // Sample stream
  input logic                   s_axis_tvalid,
  input logic [AXIS_DATA_W-1:0] s_axis_tdata,
  input logic [AXIS_USER_W-1:0] s_axis_tuser,
  input logic                   s_axis_tlast,

  // Sequencer side: commit, self-test request and grants
  input logic               configure_choice,
  input logic               selftest_choice,
  input logic               grant_choice,
  input logic [FRAME_W-1:0] frame_choice,

  // Geometry and tone settings written into a slot context at admission
  input logic [3:0] tx_choice,
  input logic [7:0] loop_choice,
  input logic [7:0] beats_choice,
  input logic       tone_add_choice,

  // Conditioning side and tone sums. The job and release choices drive the
  // stand-in of the line conditioning in the proof only
  input logic           job_ready_choice,
  input logic           release_choice,
  input logic           release_half_choice,
  input logic           smp_ready_choice,
  input mrs_tone_pair_t sum_choice
);

  // Position of a beat in a frame, in the order the lines come
  typedef struct packed {
    logic [LOOP_W-1:0]     loop;
    logic [TX_W-1:0]       tx;
    logic [RX_W-1:0]       rx;
    logic [BEAT_IDX_W-1:0] beat;
  } position_t;

  typedef struct packed {
    logic [TX_W-1:0]       last_tx;
    logic [LOOP_W-1:0]     last_loop;
    logic [BEAT_IDX_W-1:0] last_beat;
  } geometry_t;

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_FRAME = 2'd2;

  logic init_q = 1'b1;
  logic rst_n;

  // Reset in the first cycle, and later whenever the solver asks
  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q && !reset;

  mrs_cfg_if cfg ();
  mrs_acq_if acq ();
  mrs_tone_if tone ();
  mrs_evt_if evt ();
  mrs_hs_if #(.W($bits(mrs_smp_t))) smp (
    .clk  (clk),
    .rst_n(rst_n)
  );

  logic s_axis_tready;

  mrs_ingest u_ingest (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tuser (s_axis_tuser),
    .s_axis_tlast (s_axis_tlast),
    .cfg          (cfg),
    .acq          (acq),
    .tone         (tone),
    .smp          (smp),
    .evt          (evt)
  );

  //--------------------------------------------------------------------------
  // Generated frame beat source, on the geometry of the named slot

  mrs_tone_gen u_gen (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (tone.gen_start),
    .n_tx      (cfg.ctx[tone.gen_slot].n_tx),
    .n_loop    (cfg.ctx[tone.gen_slot].n_loop),
    .line_beats(cfg.ctx[tone.gen_slot].n_samp[8:1]),
    .valid     (tone.gen_valid),
    .ready     (tone.gen_ready),
    .user      (tone.gen_user),
    .last      (tone.gen_last)
  );

  // Return the sums of a tone request after the tone latency
  logic [TONE_LATENCY-1:0] asked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_q <= '0;
    end else begin
      asked_q <= {asked_q[TONE_LATENCY-2:0], tone.req_valid};
    end
  end

  assign tone.sum_valid = asked_q[TONE_LATENCY-1];
  assign tone.sum       = sum_choice;
  assign smp.ready      = smp_ready_choice;

  //--------------------------------------------------------------------------
  // Sequencer side of the admission

  logic configured_q;
  logic gen_pending_q;
  logic slot_q;
  logic gen_grant;

  assign gen_grant = acq.req && acq.grant && acq.req_generated;

  // Commit once, hold a self-test request until its generated grant, and
  // take the slots in turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      configured_q  <= 1'b0;
      gen_pending_q <= 1'b0;
      slot_q        <= 1'b0;
    end else begin
      slot_q <= slot_q ^ acq.grant;
      if (configure_choice) begin
        configured_q <= 1'b1;
      end
      if (gen_grant) begin
        gen_pending_q <= 1'b0;
      end else if (selftest_choice) begin
        gen_pending_q <= 1'b1;
      end
    end
  end

  // Grant at any cycle with a request, to the two slots in turn
  assign acq.grant       = rst_n && acq.req && grant_choice;
  assign acq.slot        = slot_q;
  assign acq.frame       = frame_choice;
  assign acq.gen_pending = gen_pending_q;
  assign cfg.configured  = configured_q;

  //--------------------------------------------------------------------------
  // Slot contexts

  logic [3:0] n_tx_in;
  logic [7:0] n_loop_in;
  logic [8:0] n_samp_in;
  logic [3:0] n_tx_q     [2];
  logic [7:0] n_loop_q   [2];
  logic [8:0] n_samp_q   [2];
  logic       tone_add_q [2];
  logic       generated_q[2];

  // Clamp the geometry to its limits: N_tx and N_l from 1, N_s even from 2
  assign n_tx_in   = (tx_choice >= 4'(TX_LIMIT)) ? 4'(TX_LIMIT) : tx_choice + 4'd1;
  assign n_loop_in = (loop_choice >= 8'(LOOP_LIMIT)) ? 8'(LOOP_LIMIT) : loop_choice + 8'd1;
  assign n_samp_in = (beats_choice >= 8'(BEATS_LIMIT)) ? 9'(2 * BEATS_LIMIT)
                                                       : {beats_choice + 8'd1, 1'b0};

  // Write the admitted frame's settings into its slot, which then holds them
  // until the next admission to that slot
  for (genvar s = 0; s < 2; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (acq.grant && (acq.slot == 1'(s))) begin
        n_tx_q[s]      <= n_tx_in;
        n_loop_q[s]    <= n_loop_in;
        n_samp_q[s]    <= n_samp_in;
        tone_add_q[s]  <= tone_add_choice;
        generated_q[s] <= acq.req_generated;
      end
    end

    always_comb begin
      cfg.ctx[s]           = '0;
      cfg.ctx[s].n_tx      = n_tx_q[s];
      cfg.ctx[s].n_loop    = n_loop_q[s];
      cfg.ctx[s].n_samp    = n_samp_q[s];
      cfg.ctx[s].tone_add  = tone_add_q[s];
      cfg.ctx[s].generated = generated_q[s];
    end
  end

  //--------------------------------------------------------------------------
  // Reference of the generated frame

  logic      granted_q;
  logic      owner_q;
  logic      owner_past_q;
  logic      started_q;
  logic      frame_slot_q;
  geometry_t geometry;
  logic      gen_take;
  logic      judged;
  logic      frame_end;
  position_t gen_pos_q;
  logic      gen_first_q;
  logic      gen_done_q;
  position_t judged_pos_q;
  logic      judged_first_q;

  function automatic logic is_last(position_t pos, geometry_t geo);
    return (pos.beat == geo.last_beat) && (pos.rx == RX_W'(N_RX - 1))
        && (pos.tx == geo.last_tx) && (pos.loop == geo.last_loop);
  endfunction

  // Step the receiver, then the slot, then the loop at the end of a line
  function automatic position_t next_position(position_t pos, geometry_t geo);
    position_t next;
    next = pos;
    if (pos.beat != geo.last_beat) begin
      next.beat = pos.beat + 1'b1;
    end else begin
      next.beat = '0;
      next.rx   = pos.rx + 1'b1;
      if (pos.rx == RX_W'(N_RX - 1)) begin
        next.tx = (pos.tx == geo.last_tx) ? '0 : pos.tx + 1'b1;
        if (pos.tx == geo.last_tx) begin
          next.loop = pos.loop + 1'b1;
        end
      end
    end
    return next;
  endfunction

  // Form the beat word as the generator sends it, TUSER above TLAST
  function automatic logic [AXIS_USER_W:0] beat_word(position_t pos, logic first,
                                                     geometry_t geo);
    mrs_tuser_t user;
    user = '{frame_start: first, loop: pos.loop, tx: pos.tx, rx: pos.rx};
    return {AXIS_USER_W'(user), pos.beat == geo.last_beat};
  endfunction

  assign geometry.last_tx   = TX_W'(n_tx_q[frame_slot_q] - 4'd1);
  assign geometry.last_loop = LOOP_W'(n_loop_q[frame_slot_q] - 8'd1);
  assign geometry.last_beat = BEAT_IDX_W'(n_samp_q[frame_slot_q][8:1] - 8'd1);

  assign gen_take  = tone.gen_valid && tone.gen_ready;
  assign judged    = owner_q && u_ingest.beat_valid && u_ingest.beat_ready;
  assign frame_end = judged && is_last(judged_pos_q, geometry);

  // Give the input to the generator from the cycle after its grant until the
  // frame's last line is judged or the frame aborts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q    <= 1'b0;
      owner_q      <= 1'b0;
      owner_past_q <= 1'b0;
      started_q    <= 1'b0;
    end else begin
      granted_q    <= gen_grant;
      owner_past_q <= owner_q;
      if (gen_grant) begin
        owner_q   <= 1'b1;
        started_q <= 1'b0;
      end else if (frame_end || u_ingest.u_rx.abort) begin
        owner_q <= 1'b0;
      end
      if (tone.gen_start) begin
        started_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gen_grant) begin
      frame_slot_q <= acq.slot;
    end
  end

  // Follow the beats offered by the generator and the beats judged by ingest
  always_ff @(posedge clk) begin
    if (gen_grant) begin
      gen_pos_q      <= '0;
      gen_first_q    <= 1'b1;
      gen_done_q     <= 1'b0;
      judged_pos_q   <= '0;
      judged_first_q <= 1'b1;
    end else begin
      if (gen_take) begin
        gen_pos_q   <= next_position(gen_pos_q, geometry);
        gen_first_q <= 1'b0;
        gen_done_q  <= is_last(gen_pos_q, geometry);
      end
      if (judged) begin
        judged_pos_q   <= next_position(judged_pos_q, geometry);
        judged_first_q <= 1'b0;
      end
    end
  end

  //--------------------------------------------------------------------------
  // Properties

  always @(posedge clk) begin
    if (rst_n) begin
      // Stream held while the generator owns the input
      a_stream_held : assert (!(owner_q && s_axis_tvalid && s_axis_tready));
      a_ready_low : assert (!(owner_q && s_axis_tready));
      a_stream_kept : assert (!(owner_q && u_ingest.stream_valid && u_ingest.stream_ready));
      a_gen_owned : assert (!tone.gen_valid || owner_q);

      // One generated frame per request
      a_gen_start : assert (tone.gen_start == granted_q);
      a_gen_slot : assert (!tone.gen_start || (tone.gen_slot == frame_slot_q));
      a_req_pending : assert (!acq.req_generated || (acq.req && acq.gen_pending));
      a_req_ahead :
      assert (!(acq.gen_pending && cfg.configured && (u_ingest.u_rx.state == STATE_IDLE))
              || acq.req_generated);

      // Well-formed generated frame, never aborted
      a_gen_word :
      assert (!tone.gen_valid || ({tone.gen_user, tone.gen_last}
                                  == beat_word(gen_pos_q, gen_first_q, geometry)));
      a_gen_end : assert (!tone.gen_valid || !gen_done_q);
      a_no_abort : assert (!(evt.line_abort && owner_past_q));
      a_owner : assert (u_ingest.generator_owns == owner_q);
    end
  end

  //--------------------------------------------------------------------------
  // Invariants for the induction step

  logic                 skid_ready;
  logic                 head_valid;
  logic                 spare_valid;
  logic [AXIS_USER_W:0] head_word;
  logic [AXIS_USER_W:0] spare_word;
  position_t            judged_next;
  position_t            judged_after;
  logic                 in_frame;

  assign skid_ready   = u_ingest.u_gen_skid.ready_q;
  assign head_valid   = u_ingest.u_gen_skid.head_valid_q;
  assign spare_valid  = u_ingest.u_gen_skid.spare_valid_q;
  assign head_word    = u_ingest.u_gen_skid.head_data_q;
  assign spare_word   = u_ingest.u_gen_skid.spare_data_q;
  assign judged_next  = next_position(judged_pos_q, geometry);
  assign judged_after = next_position(judged_next, geometry);
  assign in_frame     = u_ingest.u_rx.state == STATE_FRAME;

  always @(posedge clk) begin
    if (rst_n) begin
      a_idle :
      assert (owner_q
              || !(u_gen.active_q || skid_ready || head_valid || spare_valid || granted_q));
      a_owner_state :
      assert (!owner_q || (u_ingest.u_rx.generated_q && (u_ingest.u_rx.slot_q == frame_slot_q)
                           && (u_ingest.u_rx.state != STATE_IDLE)));
      a_started : assert (!owner_q || (started_q != granted_q));
      a_before_start :
      assert (!granted_q || (!u_gen.active_q && !skid_ready && !head_valid && !spare_valid
                             && gen_first_q && !gen_done_q && judged_first_q
                             && (gen_pos_q == '0) && (judged_pos_q == '0) && !in_frame));
      a_configured : assert ((u_ingest.u_rx.state == STATE_IDLE) || configured_q);
      a_geometry :
      assert (!owner_q
              || ((n_tx_q[frame_slot_q] >= 4'd1) && (n_tx_q[frame_slot_q] <= 4'(TX_LIMIT))
                  && (n_loop_q[frame_slot_q] >= 8'd1) && (n_loop_q[frame_slot_q] <= 8'(LOOP_LIMIT))
                  && (n_samp_q[frame_slot_q] >= 9'd2)
                  && (n_samp_q[frame_slot_q] <= 9'(2 * BEATS_LIMIT))
                  && !n_samp_q[frame_slot_q][0]));
      a_skid_shape : assert (!spare_valid || (head_valid && !skid_ready));
      a_load_empty : assert (!owner_q || in_frame || (judged_first_q && (judged_pos_q == '0)));

      // Generator state against the reference
      a_gen_active : assert (!(owner_q && started_q) || (u_gen.active_q == !gen_done_q));
      a_gen_geometry :
      assert (!(owner_q && started_q)
              || ((u_gen.last_tx_q == geometry.last_tx) && (u_gen.last_loop_q == geometry.last_loop)
                  && (u_gen.last_beat_q == geometry.last_beat)));
      a_gen_position :
      assert (!(owner_q && u_gen.active_q)
              || ((u_gen.loop_q == gen_pos_q.loop) && (u_gen.tx_q == gen_pos_q.tx)
                  && (u_gen.rx_q == gen_pos_q.rx) && (u_gen.beat_q == gen_pos_q.beat)
                  && (u_gen.first_q == gen_first_q)
                  && (u_gen.line_last_q == (gen_pos_q.beat == geometry.last_beat))));
      a_gen_range :
      assert (!owner_q || gen_done_q
              || ((gen_pos_q.beat <= geometry.last_beat) && (gen_pos_q.tx <= geometry.last_tx)
                  && (gen_pos_q.loop <= geometry.last_loop)));
      a_gen_first : assert (!owner_q || (gen_first_q == (gen_pos_q == '0)) || gen_done_q);

      // Beats between the generator and the judge
      a_skid_none :
      assert (!owner_q || head_valid
              || (!gen_done_q && (gen_pos_q == judged_pos_q) && (gen_first_q == judged_first_q)));
      a_skid_head :
      assert (!(owner_q && head_valid)
              || (head_word == beat_word(judged_pos_q, judged_first_q, geometry)));
      a_skid_one :
      assert (!(owner_q && head_valid && !spare_valid)
              || (is_last(judged_pos_q, geometry) ? gen_done_q
                  : (!gen_done_q && !gen_first_q && (gen_pos_q == judged_next))));
      a_skid_two :
      assert (!(owner_q && spare_valid)
              || (!is_last(judged_pos_q, geometry)
                  && (spare_word == beat_word(judged_next, 1'b0, geometry))
                  && (is_last(judged_next, geometry) ? gen_done_q
                      : (!gen_done_q && !gen_first_q && (gen_pos_q == judged_after)))));
      a_judged_range :
      assert (!owner_q
              || ((judged_pos_q.beat <= geometry.last_beat) && (judged_pos_q.tx <= geometry.last_tx)
                  && (judged_pos_q.loop <= geometry.last_loop)));
      a_judged_first : assert (!owner_q || (judged_first_q == (judged_pos_q == '0)));

      // Judge state against the reference
      a_judge_position :
      assert (!(owner_q && in_frame)
              || ((u_ingest.u_rx.exp_loop == judged_pos_q.loop)
                  && (u_ingest.u_rx.exp_tx == judged_pos_q.tx)
                  && (u_ingest.u_rx.exp_rx == judged_pos_q.rx)
                  && (u_ingest.u_rx.beat_index == judged_pos_q.beat)
                  && (u_ingest.u_rx.first_beat == judged_first_q)));
      a_judge_geometry :
      assert (!(owner_q && in_frame)
              || ((u_ingest.u_rx.last_tx == geometry.last_tx)
                  && (u_ingest.u_rx.last_loop == geometry.last_loop)
                  && (u_ingest.u_rx.last_beat == geometry.last_beat)));
    end
  end

endmodule
