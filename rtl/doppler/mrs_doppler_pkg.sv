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
  localparam int unsigned QUAD_W = $clog2(TILE_QUADS);
  localparam int unsigned XFORM_W = PAIR_CH_W + 1;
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
    logic               half;
    logic [XFORM_W-1:0] channel;
    logic               last;
    logic [PHASE_W-1:0] phase_step;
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

  // BFP format
  localparam int unsigned QUAD_RX = N_RX / TILE_QUADS;

  // Output macros: eight rows of eight banks, 256 words each. In the 16-bit format
  // rows 4h to 4h + 3 form half h. In the BFP format rows 0 and 4 are the staging
  // buffers and the other six rows hold two block regions each.
  localparam int unsigned OUT_ROWS = 8;
  localparam int unsigned OUT_ROW_W = $clog2(OUT_ROWS);
  localparam int unsigned OUT_WORDS = 256;
  localparam int unsigned OUT_WORD_W = $clog2(OUT_WORDS);

  // BFP transform order: slot of the group, bin, receiver pair
  localparam int unsigned GROUP_SLOT_W = 2;
  localparam int unsigned GROUP_XFORMS = N_RX / LANES;
  localparam int unsigned STAGE_BUFFERS = 2;
  localparam int unsigned ENC_LANES = 8;
  localparam int unsigned ENC_BEATS = N_RX / ENC_LANES;
  localparam int unsigned STAGE_COUNT_W = DOPPLER_W + $clog2(ENC_BEATS);
  localparam int unsigned REGIONS = 12;
  localparam int unsigned REGION_W = 4;
  localparam int unsigned REGION_STEP = 8;
  localparam int unsigned BIN_CNT_W = 4;

  // Tile buffer word of a BFP block: four receivers with the block's scale
  typedef struct packed {
    logic                        spare;
    logic [BFP_FRAC_W-1:0]       frac;
    logic [BFP_EXP_W-1:0]        exp;
    mrs_bfp_mant_t [QUAD_RX-1:0] mant;
  } mrs_bfp_quad_t;

  // Region of a group position, counted from the pass's base modulo REGIONS
  function automatic logic [REGION_W-1:0] region_of(input logic [REGION_W-1:0] base,
                                                    input logic [GROUP_SLOT_W:0] position);
    logic [REGION_W:0] sum;
    sum = (REGION_W + 1)'(base) + (REGION_W + 1)'(position);
    if (sum >= (REGION_W + 1)'(REGIONS)) begin
      sum = sum - (REGION_W + 1)'(REGIONS);
    end
    return REGION_W'(sum);
  endfunction

  // Region base of the pass after one with this base
  function automatic logic [REGION_W-1:0] next_base(input logic [REGION_W-1:0] base);
    logic [REGION_W:0] sum;
    sum = (REGION_W + 1)'(base) + (REGION_W + 1)'(REGION_STEP);
    if (sum >= (REGION_W + 1)'(REGIONS)) begin
      sum = sum - (REGION_W + 1)'(REGIONS);
    end
    return REGION_W'(sum);
  endfunction

endpackage
