// Doppler unit definitions

package mrs_doppler_pkg;
  import mrs_pkg::*;

  // Transform geometry
  localparam int unsigned FFT_POINTS = N_DOPPLER;
  localparam int unsigned FFT_STAGES = 7;
  localparam int unsigned HALF_POINTS = FFT_POINTS / 2;
  localparam int unsigned TAU_W = 6;
  localparam int unsigned LANES = 2;
  localparam int unsigned RAILS = 2;
  localparam int unsigned PAIR_SLOTS = 2;
  localparam int unsigned PAIR_CH = PAIR_SLOTS * N_RX;
  localparam int unsigned PAIR_CH_W = 5;
  localparam int unsigned PAIR_W = 3;
  localparam int unsigned BLOCK_CNT_W = BLOCK_W + 1;
  localparam int unsigned TILE_SLOTS = 4;
  localparam int unsigned TILE_SLOT_W = $clog2(TILE_SLOTS + 1);
  localparam int unsigned TILE_ID_W = $clog2(TILE_SLOTS);

  // Arithmetic formats
  localparam int unsigned GUARD_W = 4;
  localparam int unsigned DATA_W = SAMPLE_W + GUARD_W;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned WINDOW_SHIFT = WINDOW_W - GUARD_W;
  localparam int unsigned TWIDDLE_W = 18;
  localparam int unsigned TWIDDLE_FRAC = 16;
  localparam int unsigned TWIDDLE_IDX_W = 7;
  localparam int unsigned PHASE_W = 24;
  localparam int unsigned ROT_W = 18;
  localparam int unsigned ROT_FRAC = 16;
  localparam int unsigned SINE_W = 17;
  localparam int unsigned SINE_IDX_W = 9;
  localparam int unsigned POWER_W = 39;

  // Buffers
  localparam int unsigned TILE_WORD_W = 2 * $bits(mrs_cplx16_t);
  localparam int unsigned TILE_QUADS = AXI_DATA_W / TILE_WORD_W;
  localparam int unsigned TILE_BANK_DEPTH = HALF_POINTS * N_RX / TILE_QUADS;
  localparam int unsigned TILE_ADDR_W = $clog2(TILE_BANK_DEPTH);
  localparam int unsigned BEAT_CH = AXI_DATA_W / $bits(mrs_cplx16_t);
  localparam int unsigned OUT_BANKS = BEAT_CH;
  localparam int unsigned OUT_BANK_DEPTH = LANES * FFT_POINTS * PAIR_CH / OUT_BANKS;
  localparam int unsigned OUT_ADDR_W = $clog2(OUT_BANK_DEPTH);
  localparam int unsigned CELL_W = 1 + DOPPLER_W;
  localparam int unsigned DRAIN_W = CELL_W + 2;

  // FFT data with its saturation history
  typedef struct packed {
    logic                     sat;
    logic signed [DATA_W-1:0] q;
    logic signed [DATA_W-1:0] i;
  } mrs_dsample_t;

  typedef mrs_dsample_t [RAILS-1:0] mrs_drail_t;
  typedef mrs_drail_t [LANES-1:0] mrs_dlane_t;

  // Rotation factor, cos in re and -sin in im
  typedef struct packed {
    logic signed [ROT_W-1:0] im;
    logic signed [ROT_W-1:0] re;
  } mrs_rot_t;

  // Transform descriptor from the feed to the output side
  typedef struct packed {
    logic                 half;
    logic [PAIR_CH_W-1:0] channel;
    logic                 last;
    logic [PHASE_W-1:0]   phase_step;
  } mrs_xform_t;

  // Saturating clamp of a wide signed value
  typedef struct packed {
    logic                     clamped;
    logic signed [DATA_W-1:0] value;
  } mrs_clamp_t;

  function automatic mrs_clamp_t clamp_data(input logic signed [47:0] value);
    mrs_clamp_t result;
    if (value > 48'sd524287) begin
      result.clamped = 1'b1;
      result.value   = DATA_W'(20'sd524287);
    end else if (value < -48'sd524288) begin
      result.clamped = 1'b1;
      result.value   = DATA_W'(-20'sd524288);
    end else begin
      result.clamped = 1'b0;
      result.value   = DATA_W'(value);
    end
    return result;
  endfunction

  // Bit-reversed six-bit index
  function automatic logic [TAU_W-1:0] bitrev6(input logic [TAU_W-1:0] value);
    logic [TAU_W-1:0] result;
    for (int bit_index = 0; bit_index < TAU_W; bit_index++) begin
      result[bit_index] = value[TAU_W-1-bit_index];
    end
    return result;
  endfunction

endpackage
