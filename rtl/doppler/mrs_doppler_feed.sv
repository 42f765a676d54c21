// Doppler transform feed: tile reads, BFP decoding, zero padding and window

module mrs_doppler_feed
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame; a pass is a slot pair, or a group of four slots in the BFP format
  input logic                    clear,
  input logic                    run,
  input logic                    bfp,
  input logic [ BLOCK_CNT_W-1:0] blocks,
  input logic [      PAIR_W-1:0] pairs,
  input logic [GROUP_SLOT_W-1:0] last_slot,
  input logic [             7:0] n_loop,

  // Buffer credits
  input  logic [TILE_SLOT_W-1:0] tile_credit,
  input  logic                   out_free,
  input  logic                   stage_free,
  input  logic [ TILE_SLOTS-1:0] tile_zero,
  output logic                   pass_start,
  output logic                   pass_end,
  output logic                   group_start,
  output logic [            1:0] tile_take,
  output logic [            1:0] tile_release,

  // Tile buffer reads
  output logic                   rd_en,
  output logic [  TILE_ID_W-1:0] rd_slot,
  output logic [      TAU_W-1:0] rd_tau,
  output logic [     QUAD_W-1:0] rd_quad,
  output logic [            1:0] rd_group,
  input  logic [TILE_WORD_W-1:0] rd_word [RAILS],

  // Tables
  output logic                window_en,
  output logic [   TAU_W-1:0] window_tau,
  input  logic [WINDOW_W-1:0] window    [RAILS],
  output logic                step_en,
  output logic [    TX_W-1:0] step_slot,
  input  logic [ PHASE_W-1:0] step,

  // Descriptors and FFT input
  output logic                   desc_push,
  output mrs_xform_t             desc,
  output logic                   fft_valid,
  output logic       [TAU_W-1:0] fft_tau,
  output mrs_dlane_t             fft_data
);

  localparam int unsigned DECODE_LAT = 2;
  localparam int unsigned LATENCY = 4;
  localparam int unsigned BFP_LATENCY = LATENCY + DECODE_LAT;
  localparam int unsigned PROD_W = SAMPLE_W + WINDOW_W + 1;
  localparam int unsigned SPLIT_W = WINDOW_W / 2;
  localparam int unsigned PART_W = SAMPLE_W + SPLIT_W + 1;
  localparam logic [TAU_W-1:0] TAU_LAST = TAU_W'(HALF_POINTS - 1);
  localparam logic [XFORM_W-1:0] PAIR_LAST = XFORM_W'(PAIR_CH - 1);
  localparam int unsigned GROUP_W = $clog2(GROUP_XFORMS);
  localparam logic [GROUP_W-1:0] GROUP_LAST = GROUP_W'(GROUP_XFORMS - 1);

  logic           [       TAU_W-1:0] tau;
  logic                              active;
  logic           [     XFORM_W-1:0] channel;
  logic           [     BLOCK_W-1:0] block;
  logic           [      PAIR_W-1:0] pair;
  logic                              half;
  logic                              group_half;
  logic                              last_pass;
  logic                              finished;
  logic                              last_group;
  logic                              next_last_group;
  logic                              plan_last_group;
  logic                              plan_short;
  logic           [GROUP_SLOT_W-1:0] pass_last_slot;
  logic           [     XFORM_W-1:0] channel_last;
  logic                              window_end;
  logic                              xform_end;
  logic           [     XFORM_W-1:0] next_channel;
  logic                              end_of_pass;
  logic                              more_work;
  logic                              tile_first;
  logic           [             1:0] take_need;
  logic                              buffer_free;
  logic                              can_run;
  logic                              run_next;
  logic           [       RAILS-1:0] zero;
  logic           [       RAILS-1:0] zero_q;
  logic                              pick_q;
  logic                              half_q;
  logic           [     XFORM_W-1:0] channel_q;
  logic                              group_end_q;
  logic                              desc_due_q;
  logic           [ BFP_LATENCY-1:0] valid_delay;
  logic           [       TAU_W-1:0] tau_delay       [BFP_LATENCY];
  mrs_cplx16_t                       sample          [      LANES] [RAILS];
  logic           [    WINDOW_W-1:0] window_a        [      RAILS];
  logic           [    WINDOW_W-1:0] window_b        [      RAILS];
  logic           [    WINDOW_W-1:0] weight          [      RAILS];
  logic signed    [      PART_W-1:0] low_i_q         [      LANES] [RAILS];
  logic signed    [      PART_W-1:0] low_q_q         [      LANES] [RAILS];
  logic signed    [      PART_W-1:0] high_i_q        [      LANES] [RAILS];
  logic signed    [      PART_W-1:0] high_q_q        [      LANES] [RAILS];
  logic signed    [      PROD_W-1:0] prod_i_q        [      LANES] [RAILS];
  logic signed    [      PROD_W-1:0] prod_q_q        [      LANES] [RAILS];
  mrs_bfp_quad_t                     quad            [      RAILS];
  mrs_bfp_block_t                    decode_block    [      RAILS];
  logic           [       RAILS-1:0] decode_ready;
  logic           [       RAILS-1:0] decode_valid;
  logic           [       RAILS-1:0] decode_format;
  logic           [       RAILS-1:0] decode_tag;
  mrs_cplx16_t    [        N_RX-1:0] decode_sample   [      RAILS];
  logic                              unused_decode;

  mrs_doppler_pass_cnt u_pass (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .advance (pass_end),
    .blocks  (blocks),
    .pairs   (pairs),
    .block   (block),
    .pair    (pair),
    .half    (half),
    .finished(finished)
  );

  assign last_group = (pair == pairs - PAIR_W'(1));
  assign last_pass  = last_group && (BLOCK_CNT_W'(block) == blocks - BLOCK_CNT_W'(1));

  // Free-running sample counter; every transform starts when it wraps, which keeps
  // the commutator phases of the FFT aligned across gaps between passes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tau <= '0;
    end else begin
      tau <= tau + 1'b1;
    end
  end

  // Transforms of a pass. A BFP pass runs only the slots of its group below N_tx,
  // sixteen transforms each.
  assign pass_last_slot = last_group ? last_slot : GROUP_SLOT_W'(BFP_GROUP_SLOTS - 1);
  assign channel_last = bfp ? {pass_last_slot, 4'hF} : PAIR_LAST;

  // Decide at every wrap of the counter whether the next transform runs. A tile is
  // taken at its first transform and released after its last, and a pass (a group in
  // the BFP format) takes an output buffer at its first transform.
  assign window_end = (tau == TAU_LAST);
  assign xform_end = window_end && active;
  assign end_of_pass = xform_end && (channel == channel_last);
  assign next_channel = end_of_pass ? '0 : (active ? channel + 1'b1 : channel);
  assign more_work = end_of_pass ? !last_pass : !finished;

  // Find the pass of the next transform, which is the next one at the end of a pass.
  // A BFP pass of one or two slots reads one tile, and takes the zero tile with it.
  assign next_last_group = last_group ? (pairs == PAIR_W'(1)) : (pair + PAIR_W'(2) == pairs);
  assign plan_last_group = end_of_pass ? next_last_group : last_group;
  assign plan_short = bfp && plan_last_group && !last_slot[1];

  assign tile_first = bfp ? (next_channel[4:0] == '0) : (next_channel[RX_W-1:0] == '0);
  assign take_need = (plan_short && (next_channel == '0)) ? 2'd2 : 2'd1;
  assign buffer_free = bfp ? ((next_channel[GROUP_W-1:0] != '0) || stage_free)
                           : ((next_channel != '0) || out_free);
  assign can_run = run && more_work && buffer_free
                 && (!tile_first || (tile_credit >= TILE_SLOT_W'(take_need)));
  assign run_next = window_end && can_run;

  assign pass_end = end_of_pass;
  assign pass_start = run_next && !bfp && (next_channel == '0);
  assign group_start = run_next && bfp && (next_channel[GROUP_W-1:0] == '0);
  assign tile_take = (run_next && tile_first) ? take_need : 2'd0;

  always_comb begin
    tile_release = 2'd0;
    if (bfp) begin
      if (end_of_pass) begin
        tile_release = pass_last_slot[1] ? 2'd1 : 2'd2;
      end else if (xform_end && (channel == PAIR_LAST)) begin
        // The first tile of a BFP pass holds as many transforms as a 16-bit pass
        tile_release = 2'd1;
      end
    end else if (xform_end && (channel[RX_W-1:0] == RX_W'(N_RX - 1))) begin
      tile_release = 2'd1;
    end
  end

  // Follow the reader's slot rotation
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_slot <= '0;
    end else begin
      rd_slot <= rd_slot + TILE_ID_W'(tile_release);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active  <= 1'b0;
      channel <= '0;
    end else if (window_end) begin
      active  <= can_run;
      channel <= next_channel;
    end
  end

  // Staging buffer of a BFP group, the eight transforms of a slot and bin: groups
  // alternate
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      group_half <= 1'b0;
    end else if (xform_end && (channel[GROUP_W-1:0] == GROUP_LAST)) begin
      group_half <= !group_half;
    end
  end

  // Read loops tau and tau + 64 of the channel, with the window and phase step. A BFP
  // channel is a receiver pair of one bin: the word holds its four receivers.
  assign rd_en      = active;
  assign rd_tau     = tau;
  assign rd_quad    = bfp ? channel[2:1] : channel[QUAD_W-1:0];
  assign rd_group   = bfp ? channel[4:3] : channel[RX_W-1:QUAD_W];
  assign window_en  = active;
  assign window_tau = tau;
  assign step_en    = active && (tau == '0);
  assign step_slot  = bfp ? TX_W'({pair[1:0], channel[5:4]}) : TX_W'({pair, channel[4]});

  // Loops from N_l on and tiles marked zero give zero samples
  assign zero[0]    = (8'(tau) >= n_loop) || tile_zero[rd_slot];
  assign zero[1]    = (8'({1'b1, tau}) >= n_loop) || tile_zero[rd_slot];

  always_ff @(posedge clk) begin
    zero_q    <= zero;
    pick_q    <= channel[0];
    half_q    <= bfp ? group_half : half;
    channel_q <= channel;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_due_q <= 1'b0;
    end else begin
      desc_due_q <= step_en;
    end
  end

  // The descriptor's last flag ends a pass, or a group in the BFP format
  assign group_end_q     = bfp ? (channel_q[GROUP_W-1:0] == GROUP_LAST) : (channel_q == PAIR_LAST);
  assign desc_push       = desc_due_q;
  assign desc.half       = half_q;
  assign desc.channel    = channel_q;
  assign desc.last       = group_end_q;
  assign desc.phase_step = step;

  // Decode the two receivers of a BFP channel. Their mantissas sit in lanes 0 and 1
  // and the other lanes are zero, so synthesis keeps only two lanes of the decoder.
  for (genvar rail = 0; rail < RAILS; rail++) begin : g_decode
    assign quad[rail] = mrs_bfp_quad_t'(rd_word[rail]);

    always_comb begin
      decode_block[rail] = '0;
      if (!zero_q[rail]) begin
        decode_block[rail].exp  = quad[rail].exp;
        decode_block[rail].frac = quad[rail].frac;
        for (int lane = 0; lane < LANES; lane++) begin
          decode_block[rail].mant[lane] = quad[rail].mant[{pick_q, 1'(lane)}];
        end
      end
    end

    mrs_bfp_dec #(
      .TAG_W(1)
    ) u_decode (
      .clk             (clk),
      .rst_n           (rst_n),
      .in_valid        (valid_delay[0] && bfp),
      .in_ready        (decode_ready[rail]),
      .in_block        (decode_block[rail]),
      .in_tag          (1'b0),
      .out_valid       (decode_valid[rail]),
      .out_ready       (1'b1),
      .out_sample      (decode_sample[rail]),
      .out_format_error(decode_format[rail]),
      .out_tag         (decode_tag[rail])
    );
  end

  // Ready, format flag and tag watched by the checker only; a stored tile has passed
  // the format check on arrival
  assign unused_decode = ^{decode_ready, decode_format, decode_tag};

  // Take the decoded samples, or the words just read with padding cleared. A BFP
  // sample comes two cycles after its read, and its window waits for it.
  always_ff @(posedge clk) begin
    window_a <= window;
    window_b <= window_a;
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        if (bfp) begin
          sample[lane][rail] = decode_valid[rail] ? decode_sample[rail][lane] : '0;
        end else if (zero_q[rail] || !valid_delay[0]) begin
          sample[lane][rail] = '0;
        end else begin
          sample[lane][rail] = mrs_cplx16_t'(rd_word[rail][lane*SAMPLE_W*2+:SAMPLE_W*2]);
        end
      end
    end
    for (int rail = 0; rail < RAILS; rail++) begin
      weight[rail] = bfp ? window_b[rail] : window[rail];
    end
  end

  // Window multiply over two stages: products with each half of the window, then
  // their sum, then the round to four guard bits
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        low_i_q[lane][rail] <= sample[lane][rail].i * $signed({1'b0, weight[rail][SPLIT_W-1:0]});
        low_q_q[lane][rail] <= sample[lane][rail].q * $signed({1'b0, weight[rail][SPLIT_W-1:0]});
        high_i_q[lane][rail] <= sample[lane][rail].i * $signed(
          {1'b0, weight[rail][WINDOW_W-1:SPLIT_W]}
        );
        high_q_q[lane][rail] <= sample[lane][rail].q * $signed(
          {1'b0, weight[rail][WINDOW_W-1:SPLIT_W]}
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        prod_i_q[lane][rail] <= (PROD_W'(high_i_q[lane][rail]) <<< SPLIT_W)
                              + PROD_W'(low_i_q[lane][rail]);
        prod_q_q[lane][rail] <= (PROD_W'(high_q_q[lane][rail]) <<< SPLIT_W)
                              + PROD_W'(low_q_q[lane][rail]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        fft_data[lane][rail].i <= DATA_W'((prod_i_q[lane][rail]
                                           + PROD_W'(1 << (WINDOW_SHIFT - 1))) >>> WINDOW_SHIFT);
        fft_data[lane][rail].q <= DATA_W'((prod_q_q[lane][rail]
                                           + PROD_W'(1 << (WINDOW_SHIFT - 1))) >>> WINDOW_SHIFT);
        fft_data[lane][rail].sat <= 1'b0;
      end
    end
  end

  // Timing of the samples
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
    end else begin
      valid_delay <= BFP_LATENCY'({valid_delay, active});
    end
  end

  always_ff @(posedge clk) begin
    tau_delay[0] <= tau;
    for (int stage = 1; stage < BFP_LATENCY; stage++) begin
      tau_delay[stage] <= tau_delay[stage-1];
    end
  end

  assign fft_valid = bfp ? valid_delay[BFP_LATENCY-1] : valid_delay[LATENCY-1];
  assign fft_tau   = bfp ? tau_delay[BFP_LATENCY-1] : tau_delay[LATENCY-1];

endmodule
