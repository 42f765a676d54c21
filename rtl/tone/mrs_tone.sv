// Tone generator

module mrs_tone
  import mrs_pkg::*;
(
  input logic            clk,
  input logic            rst_n,
        mrs_cfg_if.unit  cfg,
        mrs_tbl_if.unit  tbl,
        mrs_tone_if.tone tone
);

  localparam int unsigned STAGES = 17;
  localparam int unsigned READ_STAGE = 8;
  localparam int unsigned NOISE_STAGE = 14;
  localparam int unsigned SAMPLES = 2;
  localparam int unsigned ROT_W = 18;
  localparam int unsigned WEIGHT_W = SAMPLE_W + 1;
  localparam int unsigned PROD_W = WEIGHT_W + ROT_W + 1;
  localparam int unsigned ROUND_SHIFT = 16;
  localparam int unsigned ROUND_W = PROD_W - ROUND_SHIFT;
  localparam int unsigned ROT_LOW_W = 9;
  localparam int unsigned SUM_LOW_W = 14;
  localparam logic signed [ROUND_W-1:0] TONE_MAX = ROUND_W'(32767);
  localparam logic signed [ROUND_W-1:0] TONE_MIN = -ROUND_W'(32768);

  if (STAGES != TONE_LATENCY) begin : g_latency
    $error("tone pipeline of %0d stages, TONE_LATENCY is %0d", STAGES, TONE_LATENCY);
  end

  typedef struct packed {
    logic            slot;
    logic            first;
    logic            line_start;
    logic [TX_W-1:0] tx;
    logic [RX_W-1:0] rx;
  } token_t;

  typedef struct packed {
    logic signed [WEIGHT_W-1:0] im;
    logic signed [WEIGHT_W-1:0] re;
  } rotated_t;

  // Weight times j^quad, so that the product takes the cosine and sine of the
  // angle within its quadrant
  function automatic rotated_t rotate(mrs_cplx16_t weight, logic [1:0] quad);
    logic signed [WEIGHT_W-1:0] re;
    logic signed [WEIGHT_W-1:0] im;
    re = WEIGHT_W'(weight.i);
    im = WEIGHT_W'(weight.q);
    unique case (quad)
      2'd0:    return '{re: re, im: im};
      2'd1:    return '{re: -im, im: re};
      2'd2:    return '{re: -re, im: -im};
      default: return '{re: im, im: -re};
    endcase
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] round_sat(logic signed [PROD_W-1:0] value);
    logic signed [ROUND_W-1:0] rounded;
    rounded = ROUND_W'((value + PROD_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
    if (rounded > TONE_MAX) begin
      return SAMPLE_W'(TONE_MAX);
    end else if (rounded < TONE_MIN) begin
      return SAMPLE_W'(TONE_MIN);
    end
    return SAMPLE_W'(rounded);
  endfunction

  // Generated frame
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

  // Request pipeline
  logic   [STAGES:1] valid_q;
  token_t            token_q [1:NOISE_STAGE];
  token_t            token;

  assign token = '{
          slot: tone.req.slot,
          first: tone.req.first,
          line_start: tone.req.first || (tone.req.beat == '0),
          tx: tone.req.tx,
          rx: tone.req.rx
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], tone.req_valid};
    end
  end

  always_ff @(posedge clk) begin
    token_q[1] <= token;
    for (int stage = 2; stage <= NOISE_STAGE; stage++) begin
      token_q[stage] <= token_q[stage-1];
    end
  end

  // Phase of both samples
  logic [TONE_PHASE_W-1:0] theta[SAMPLES];

  mrs_tone_phase u_phase (
    .clk  (clk),
    .alpha(cfg.ctx[tone.req.slot].tone_alpha),
    .beta (cfg.ctx[tone.req.slot].tone_beta),
    .n_tx (cfg.ctx[tone.req.slot].n_tx),
    .loop (tone.req.loop),
    .tx   (tone.req.tx),
    .beat (tone.req.beat),
    .theta(theta)
  );

  // Weight of the line, read on its first beat
  mrs_cplx16_t weight;

  mrs_tone_weight u_weight (
    .clk       (clk),
    .rst_n     (rst_n),
    .tbl       (tbl),
    .read      (valid_q[READ_STAGE] && token_q[READ_STAGE].line_start),
    .read_set  (cfg.ctx[token_q[READ_STAGE].slot].table_set),
    .read_index({token_q[READ_STAGE].tx, token_q[READ_STAGE].rx}),
    .weight    (weight)
  );

  // Tone of each sample
  logic signed [SAMPLE_W-1:0] tone_i_q[SAMPLES];
  logic signed [SAMPLE_W-1:0] tone_q_q[SAMPLES];

  for (genvar s = 0; s < SAMPLES; s++) begin : g_sample
    logic        [       1:0] quad;
    logic signed [ ROT_W-1:0] sn;
    logic signed [ ROT_W-1:0] cs;
    rotated_t                 rotated;
    logic signed [PROD_W-1:0] prod_re;
    logic signed [PROD_W-1:0] prod_im;

    mrs_tone_sine u_sine (
      .clk  (clk),
      .theta(theta[s]),
      .quad (quad),
      .sn   (sn),
      .cs   (cs)
    );

    assign rotated = rotate(weight, quad);

    mrs_cmul #(
      .A_W      (WEIGHT_W),
      .B_W      (ROT_W),
      .B_LOW_W  (ROT_LOW_W),
      .SUM_LOW_W(SUM_LOW_W)
    ) u_mul (
      .clk (clk),
      .en  (1'b1),
      .a_re(rotated.re),
      .a_im(rotated.im),
      .b_re(cs),
      .b_im(sn),
      .p_re(prod_re),
      .p_im(prod_im)
    );

    always_ff @(posedge clk) begin
      tone_i_q[s] <= round_sat(prod_re);
      tone_q_q[s] <= round_sat(prod_im);
    end
  end

  // Noise of the beat
  logic signed [SAMPLE_W-1:0] noise[2*SAMPLES];

  mrs_tone_noise u_noise (
    .clk  (clk),
    .rst_n(rst_n),
    .draw (valid_q[NOISE_STAGE]),
    .first(token_q[NOISE_STAGE].first),
    .seed (cfg.ctx[token_q[NOISE_STAGE].slot].tone_seed),
    .width(cfg.ctx[token_q[NOISE_STAGE].slot].tone_noise),
    .noise(noise)
  );

  // Add tone and noise
  mrs_tone_pair_t sum_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SAMPLES; s++) begin
      sum_q[s].i <= TONE_SUM_W'(tone_i_q[s]) + TONE_SUM_W'(noise[2*s]);
      sum_q[s].q <= TONE_SUM_W'(tone_q_q[s]) + TONE_SUM_W'(noise[2*s+1]);
    end
  end

  assign tone.sum       = sum_q;
  assign tone.sum_valid = valid_q[STAGES];

endmodule
