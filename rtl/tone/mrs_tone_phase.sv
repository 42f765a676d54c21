// Tone phase of the two samples of a beat

module mrs_tone_phase
  import mrs_pkg::*;
(
  input  logic                    clk,
  input  logic [TONE_PHASE_W-1:0] alpha,
  input  logic [TONE_PHASE_W-1:0] beta,
  input  logic [             3:0] n_tx,
  input  logic [      LOOP_W-1:0] loop,
  input  logic [        TX_W-1:0] tx,
  input  logic [ TONE_BEAT_W-1:0] beat,
  output logic [TONE_PHASE_W-1:0] theta[2]
);

  // Form each product from the two 12-bit halves of the phase step and keep
  // only its low 24 bits, because the phase is taken modulo 2^24.
  localparam int unsigned HALF_W = TONE_PHASE_W / 2;
  localparam int unsigned CHIRP_W = 11;
  localparam int unsigned SAMPLE_PROD_W = HALF_W + SAMP_IDX_W;
  localparam int unsigned CHIRP_PROD_W = HALF_W + CHIRP_W;

  logic [ TONE_PHASE_W-1:0] alpha_q       [3];
  logic [ TONE_PHASE_W-1:0] beta_q        [3];
  logic [              3:0] n_tx_q;
  logic [       LOOP_W-1:0] loop_q;
  logic [         TX_W-1:0] tx_q          [2];
  logic [   SAMP_IDX_W-1:0] even_index_q;
  logic [SAMPLE_PROD_W-1:0] sample_low_q;
  logic [       HALF_W-1:0] sample_high_q;
  logic [      CHIRP_W-1:0] loops_q;
  logic [ TONE_PHASE_W-1:0] sample_q;
  logic [      CHIRP_W-1:0] chirp_q;
  logic [ TONE_PHASE_W-1:0] even_q        [2];
  logic [ TONE_PHASE_W-1:0] odd_q         [2];
  logic [ CHIRP_PROD_W-1:0] chirp_low_q;
  logic [       HALF_W-1:0] chirp_high_q;
  logic [ TONE_PHASE_W-1:0] chirp_phase_q;

  // Register the request and its settings
  always_ff @(posedge clk) begin
    alpha_q[0]   <= alpha;
    beta_q[0]    <= beta;
    n_tx_q       <= n_tx;
    loop_q       <= loop;
    tx_q[0]      <= tx;
    even_index_q <= {beat, 1'b0};
  end

  // Multiply the even sample index by alpha and the loop by N_tx
  always_ff @(posedge clk) begin
    sample_low_q  <= SAMPLE_PROD_W'(alpha_q[0][HALF_W-1:0]) * SAMPLE_PROD_W'(even_index_q);
    sample_high_q <= alpha_q[0][TONE_PHASE_W-1:HALF_W] * HALF_W'(even_index_q);
    loops_q       <= CHIRP_W'(loop_q) * CHIRP_W'(n_tx_q);
    tx_q[1]       <= tx_q[0];
    alpha_q[1]    <= alpha_q[0];
    beta_q[1]     <= beta_q[0];
  end

  // Join the halves, form the chirp index c = l N_tx + t
  always_ff @(posedge clk) begin
    sample_q   <= TONE_PHASE_W'(sample_low_q) + {sample_high_q, HALF_W'(0)};
    chirp_q    <= loops_q + CHIRP_W'(tx_q[1]);
    alpha_q[2] <= alpha_q[1];
    beta_q[2]  <= beta_q[1];
  end

  // Step to the odd sample, multiply beta by c
  always_ff @(posedge clk) begin
    even_q[0]    <= sample_q;
    odd_q[0]     <= sample_q + alpha_q[2];
    chirp_low_q  <= CHIRP_PROD_W'(beta_q[2][HALF_W-1:0]) * CHIRP_PROD_W'(chirp_q);
    chirp_high_q <= beta_q[2][TONE_PHASE_W-1:HALF_W] * HALF_W'(chirp_q);
  end

  always_ff @(posedge clk) begin
    chirp_phase_q <= TONE_PHASE_W'(chirp_low_q) + {chirp_high_q, HALF_W'(0)};
    even_q[1]     <= even_q[0];
    odd_q[1]      <= odd_q[0];
  end

  // Add the chirp phase
  always_ff @(posedge clk) begin
    theta[0] <= even_q[1] + chirp_phase_q;
    theta[1] <= odd_q[1] + chirp_phase_q;
  end

endmodule
