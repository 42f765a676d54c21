// Elevation DML constants and types

package mrs_dmle_pkg;
  import mrs_pkg::*;
  import mrs_dml_pkg::*;

  // Subarray and sweep
  localparam int unsigned EL_LEN = N_EL;
  localparam int unsigned EL_ELEM_W = 3;
  localparam int unsigned EL_FIRST = N_AZ;
  localparam int unsigned EL_TREE_LEVELS = 3;
  localparam int unsigned EL_TREE_W = CORDIC_W + EL_TREE_LEVELS;
  localparam int unsigned EL_ROUND_SHIFT = GUARD + EL_TREE_LEVELS;

  // Energy in the scale of the products: E_n * L * KSQ / 2^23
  localparam int unsigned EL_E_RAW_W = 43;
  localparam int unsigned EL_E_NORM_W = 35;

  // Product store, two halves of one detection each
  localparam int unsigned EL_HALVES = 2;

  // Pair lanes and pair table
  localparam int unsigned EL_LANES = 8;
  localparam int unsigned EL_LANE_W = 3;
  localparam int unsigned EL_ROUNDS = N_EL_STEER / EL_LANES;
  localparam int unsigned EL_ROUND_W = 3;
  localparam int unsigned EL_OFFSETS = 32;
  localparam int unsigned EL_OFFSET_W = 5;
  localparam int unsigned EL_PAIR_ENTRIES = N_EL_STEER * EL_OFFSETS;
  localparam int unsigned EL_PAIR_BANK_DEPTH = EL_ROUNDS * EL_OFFSETS;
  localparam int unsigned EL_PAIR_BANK_ADDR_W = EL_ROUND_W + EL_OFFSET_W;
  localparam int unsigned EL_GAIN_W = 18;
  localparam int unsigned EL_GAIN_FRAC = 13;
  localparam int unsigned EL_ENTRY_W = 64;

  // Words of table 8 as written through TBL_DATA
  localparam int unsigned EL_PAIR_WORDS = 2 * EL_PAIR_ENTRIES;

  typedef struct packed {
    logic [EL_GAIN_W-1:0]     gain;
    logic signed [BETA_W-1:0] beta_q;
    logic signed [BETA_W-1:0] beta_i;
  } mrs_dmle_pair_t;

  // Pair schedule: 256 lane cycles, then the closing cycle
  localparam int unsigned EL_TAU_W = 9;
  localparam int unsigned EL_TAU_LAST = EL_ROUNDS * EL_OFFSETS;
  localparam int unsigned EL_STREAM_LEN = EL_OFFSETS + EL_LANES;
  localparam int unsigned EL_STREAM_CNT_W = 6;
  localparam int unsigned EL_PROD_DEPTH = EL_HALVES * N_EL_STEER / 2;
  localparam int unsigned EL_PROD_ADDR_W = 6;

  // Pair lane control, on lane 0's timeline
  typedef struct packed {
    logic                   pair;
    logic                   pair_sel;
    logic                   load;
    logic                   load_sel;
    logic [EL_ROUND_W-1:0]  round;
    logic [EL_OFFSET_W-1:0] offset;
    logic                   last;
  } mrs_dmle_ctl_t;

endpackage
