// Doppler transform feed: tile reads, zero padding and window

module mrs_doppler_feed
  import mrs_pkg::*;
  import mrs_doppler_pkg::*;
(
  input logic clk,
  input logic rst_n,

  // Frame
  input logic                   clear,
  input logic                   run,
  input logic [BLOCK_CNT_W-1:0] blocks,
  input logic [     PAIR_W-1:0] pairs,
  input logic [            7:0] n_loop,

  // Buffer halves
  input  logic                  tiles_ready,
  input  logic                  out_free,
  input  logic [TILE_SLOTS-1:0] tile_zero,
  output logic                  pass_start,
  output logic                  pass_end,
  output logic                  tile_take,
  output logic                  tile_release,

  // Tile buffer reads
  output logic                   rd_en,
  output logic [  TILE_ID_W-1:0] rd_slot,
  output logic [      TAU_W-1:0] rd_tau,
  output logic [       RX_W-1:0] rd_receiver,
  input  logic [TILE_WORD_W-1:0] rd_word    [RAILS],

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

  localparam int unsigned LATENCY = 4;
  localparam int unsigned PROD_W = SAMPLE_W + WINDOW_W + 1;
  localparam logic [TAU_W-1:0] TAU_LAST = TAU_W'(HALF_POINTS - 1);
  localparam logic [PAIR_CH_W-1:0] CHANNEL_LAST = PAIR_CH_W'(PAIR_CH - 1);

  logic        [    TAU_W-1:0] tau;
  logic                        active;
  logic        [PAIR_CH_W-1:0] channel;
  logic        [  BLOCK_W-1:0] block;
  logic        [   PAIR_W-1:0] pair;
  logic                        half;
  logic                        last_pass;
  logic                        finished;
  logic                        window_end;
  logic        [PAIR_CH_W-1:0] next_channel;
  logic                        end_of_pass;
  logic                        more_work;
  logic                        tile_first;
  logic                        can_run;
  logic                        run_next;
  logic        [    RAILS-1:0] zero;
  logic        [    RAILS-1:0] zero_q;
  logic                        half_q;
  logic        [PAIR_CH_W-1:0] channel_q;
  logic                        desc_due_q;
  logic        [  LATENCY-1:0] valid_delay;
  logic        [    TAU_W-1:0] tau_delay    [LATENCY];
  mrs_cplx16_t                 sample_q     [  LANES] [RAILS];
  logic        [ WINDOW_W-1:0] window_q     [  RAILS];
  logic signed [   PROD_W-1:0] prod_i_q     [  LANES] [RAILS];
  logic signed [   PROD_W-1:0] prod_q_q     [  LANES] [RAILS];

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

  assign last_pass = (pair == pairs - PAIR_W'(1))
                   && (BLOCK_CNT_W'(block) == blocks - BLOCK_CNT_W'(1));

  // Free-running sample counter; every transform starts when it wraps, which keeps
  // the commutator phases of the FFT aligned across gaps between passes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tau <= '0;
    end else begin
      tau <= tau + 1'b1;
    end
  end

  // Decide at every wrap of the counter whether the next transform runs. A tile is
  // taken at its first transform and released after its sixteenth, and a pass takes
  // an output half at its first transform.
  assign window_end = (tau == TAU_LAST);
  assign next_channel = active ? channel + 1'b1 : channel;
  assign end_of_pass = window_end && active && (channel == CHANNEL_LAST);
  assign more_work = end_of_pass ? !last_pass : !finished;
  assign tile_first = (next_channel[RX_W-1:0] == '0);
  assign can_run     = run && more_work && (!tile_first || tiles_ready)
                     && ((next_channel != '0) || out_free);
  assign run_next = window_end && can_run;

  assign pass_end = end_of_pass;
  assign pass_start = run_next && (next_channel == '0);
  assign tile_take = run_next && tile_first;
  assign tile_release = window_end && active && (channel[RX_W-1:0] == RX_W'(N_RX - 1));

  // Follow the reader's slot rotation
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_slot <= '0;
    end else if (tile_release) begin
      rd_slot <= (rd_slot == TILE_ID_W'(TILE_SLOTS - 1)) ? '0 : rd_slot + 1'b1;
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

  // Read loops tau and tau + 64 of the channel, with the window and phase step
  assign rd_en       = active;
  assign rd_tau      = tau;
  assign rd_receiver = channel[RX_W-1:0];
  assign window_en   = active;
  assign window_tau  = tau;
  assign step_en     = active && (tau == '0);
  assign step_slot   = TX_W'({pair, channel[PAIR_CH_W-1]});

  // Loops from N_l on and tiles marked zero give zero samples
  assign zero[0]     = (8'(tau) >= n_loop) || tile_zero[rd_slot];
  assign zero[1]     = (8'({1'b1, tau}) >= n_loop) || tile_zero[rd_slot];

  always_ff @(posedge clk) begin
    zero_q    <= zero;
    half_q    <= half;
    channel_q <= channel;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      desc_due_q <= 1'b0;
    end else begin
      desc_due_q <= step_en;
    end
  end

  assign desc_push       = desc_due_q;
  assign desc.half       = half_q;
  assign desc.channel    = channel_q;
  assign desc.last       = (channel_q == CHANNEL_LAST);
  assign desc.phase_step = step;

  // Select the bins and clear padding
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        if (zero_q[rail] || !valid_delay[0]) begin
          sample_q[lane][rail] <= '0;
        end else begin
          sample_q[lane][rail] <= mrs_cplx16_t'(rd_word[rail][lane*SAMPLE_W*2+:SAMPLE_W*2]);
        end
      end
    end
    window_q <= window;
  end

  // Window multiply and round to four guard bits
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        prod_i_q[lane][rail] <= sample_q[lane][rail].i * $signed({1'b0, window_q[rail]});
        prod_q_q[lane][rail] <= sample_q[lane][rail].q * $signed({1'b0, window_q[rail]});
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
      valid_delay <= LATENCY'({valid_delay, active});
    end
  end

  always_ff @(posedge clk) begin
    tau_delay[0] <= tau;
    for (int stage = 1; stage < LATENCY; stage++) begin
      tau_delay[stage] <= tau_delay[stage-1];
    end
  end

  assign fft_valid = valid_delay[LATENCY-1];
  assign fft_tau   = tau_delay[LATENCY-1];

endmodule
