// Noise of one beat from the shift register

module mrs_tone_noise
  import mrs_pkg::*;
(
  input  logic                           clk,
  input  logic                           rst_n,
  input  logic                           draw,
  input  logic                           first,
  input  logic        [ TONE_SEED_W-1:0] seed,
  input  logic        [TONE_NOISE_W-1:0] width,
  output logic signed [    SAMPLE_W-1:0] noise[4]
);

  localparam int unsigned STEPS = 64;
  localparam int unsigned COMPONENTS = STEPS / SAMPLE_W;

  typedef logic [STEPS-1:0][TONE_SEED_W-1:0] taps_t;

  // Run the step rule on bit masks, so that mask j tells which bits of the
  // starting register the output bit b_j is the XOR of
  function automatic taps_t step_taps();
    logic  [TONE_SEED_W-1:0] register [TONE_SEED_W];
    logic  [TONE_SEED_W-1:0] feedback;
    taps_t                   taps;
    for (int bit_index = 0; bit_index < TONE_SEED_W; bit_index++) begin
      register[bit_index] = TONE_SEED_W'(1) << bit_index;
    end
    for (int step = 0; step < STEPS; step++) begin
      feedback = register[31] ^ register[21] ^ register[1] ^ register[0];
      for (int bit_index = TONE_SEED_W - 1; bit_index > 0; bit_index--) begin
        register[bit_index] = register[bit_index-1];
      end
      register[0] = feedback;
      taps[step]  = feedback;
    end
    return taps;
  endfunction

  localparam taps_t TAPS = step_taps();

  // Keep the low bits of a draw as a signed value. A width above 16 keeps all 16 bits.
  function automatic logic signed [SAMPLE_W-1:0] low_bits(logic [SAMPLE_W-1:0] word,
                                                          logic [TONE_NOISE_W-1:0] bits);
    logic                       sign;
    logic signed [SAMPLE_W-1:0] value;
    sign = 1'b0;
    for (int i = 0; i < SAMPLE_W; i++) begin
      if (bits == TONE_NOISE_W'(i + 1)) begin
        sign = word[i];
      end
    end
    for (int i = 0; i < SAMPLE_W; i++) begin
      value[i] = (TONE_NOISE_W'(i) < bits) ? word[i] : sign;
    end
    return value;
  endfunction

  logic [ TONE_SEED_W-1:0] state_q;
  logic [ TONE_SEED_W-1:0] start;
  logic [       STEPS-1:0] draws;
  logic [       STEPS-1:0] draws_q;
  logic [TONE_NOISE_W-1:0] width_q;
  logic [ TONE_SEED_W-1:0] next_state;

  // Start from the seed on the first beat of a frame
  assign start = first ? seed : state_q;

  for (genvar step = 0; step < STEPS; step++) begin : g_draw
    assign draws[step] = ^(start & TAPS[step]);
  end

  // The last 32 draws are the register after 64 steps, b_63 in bit 0
  for (genvar bit_index = 0; bit_index < TONE_SEED_W; bit_index++) begin : g_next
    assign next_state[bit_index] = draws[STEPS-1-bit_index];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (draw) begin
      state_q <= next_state;
    end
  end

  always_ff @(posedge clk) begin
    draws_q <= draws;
    width_q <= width;
  end

  // Cut each component to its noise width
  always_ff @(posedge clk) begin
    for (int component = 0; component < COMPONENTS; component++) begin
      noise[component] <= low_bits(draws_q[component*SAMPLE_W+:SAMPLE_W], width_q);
    end
  end

endmodule
