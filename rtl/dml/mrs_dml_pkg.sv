// DML estimator constants and types

package mrs_dml_pkg;
  import mrs_pkg::*;

  // Row and CORDIC
  localparam int unsigned ROW_LEN = N_AZ;
  localparam int unsigned ROW_IDX_W = 6;
  localparam int unsigned NORM_W = 16;
  localparam int unsigned N_MICRO = 14;
  localparam int unsigned DIR_PLANES = N_MICRO + 2;
  localparam int unsigned PLANE_W = 4;
  localparam int unsigned GUARD = 2;
  localparam int unsigned CORDIC_W = NORM_W + 2 + GUARD;
  localparam int unsigned TREE_LEVELS = 6;
  localparam int unsigned TREE_W = CORDIC_W + TREE_LEVELS;
  localparam int unsigned ROUND_SHIFT = GUARD + TREE_LEVELS;
  localparam int unsigned DIR_COPIES = 2;

  // Block exponent, signed, -4 to 15
  localparam int unsigned BEXP_W = 5;
  localparam int unsigned MAG_W = CAL_W - 1;
  localparam int unsigned LEN_W = 5;

  // Energy
  localparam int unsigned SQ_W = 2 * CAL_W;
  localparam int unsigned SQ_SPLIT = 20;
  localparam int unsigned ACC_W = 27;
  localparam int unsigned E_RAW_W = 46;
  localparam int unsigned E_NORM_W = 38;
  localparam int unsigned KSQ_W = 17;
  localparam logic [KSQ_W-1:0] KSQ = 17'd88861;
  localparam int unsigned KSQ_CHUNK = 13;
  localparam int unsigned KSQ_SHIFT = 23;
  localparam int unsigned POWER_LAT = 6;

  // Thresholds
  localparam int unsigned TAU_W = 16;
  localparam int unsigned LIMIT_W = DML_P_W + 1;
  localparam int unsigned NCI_MANT_FULL_W = NCI_MANT_W + 1;
  localparam int unsigned TAU_N_FRAC = 12;

  // Refinement
  localparam int unsigned REF_W = 16;
  localparam int unsigned QUO_W = 9;
  localparam int unsigned MAG_FRAC_W = 8;

  // DML2 lanes and pair table
  localparam int unsigned N_LANE = 32;
  localparam int unsigned LANE_W = 5;
  localparam int unsigned N_ROUND = N_STEER / N_LANE;
  localparam int unsigned ROUND_W = 3;
  localparam int unsigned N_OFFSET = 128;
  localparam int unsigned OFFSET_W = 7;
  localparam int unsigned TAU_CNT_W = 11;
  localparam int unsigned TAU_LAST = N_ROUND * N_OFFSET;
  localparam int unsigned STREAM_LEN = N_OFFSET + N_LANE;
  localparam int unsigned STREAM_CNT_W = 8;
  localparam int unsigned BETA_W = 16;
  localparam int unsigned BETA_FRAC = 15;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_FRAC = 11;
  localparam int unsigned PAIR_DEPTH = N_ROUND * N_OFFSET;
  localparam int unsigned PAIR_ADDR_W = ROUND_W + OFFSET_W;
  localparam int unsigned PROD_W = 2 * DML_R_W;
  localparam int unsigned PROD_DEPTH = DML_SLOTS * N_STEER / 2;
  localparam int unsigned PROD_ADDR_W = DML_SLOT_W + STEER_W - 1;
  localparam int unsigned VFULL_W = BETA_W + DML_R_W + 1;
  localparam int unsigned DOT_W = 2 * DML_R_W;
  localparam int unsigned W_W = DOT_W + 1;
  localparam int unsigned SIGMA_RAW_W = W_W;
  localparam int unsigned SIGMA_W = DML_P_W + 1;
  localparam int unsigned COST_W = DML_P_W;

  typedef struct packed {
    logic [GAIN_W-1:0]        gain;
    logic signed [BETA_W-1:0] beta_q;
    logic signed [BETA_W-1:0] beta_i;
  } mrs_dml_pair_t;

  // Lane control, on lane 0's timeline
  typedef struct packed {
    logic                pair;
    logic                pair_sel;
    logic                load;
    logic                load_sel;
    logic [ROUND_W-1:0]  round;
    logic [OFFSET_W-1:0] offset;
    logic                last;
  } mrs_dml_ctl_t;

  // Best pair of a lane or of the lanes before it
  typedef struct packed {
    logic                valid;
    logic [COST_W-1:0]   cost;
    logic [STEER_W-1:0]  row;
    logic [OFFSET_W-1:0] offset;
  } mrs_dml_best_t;

endpackage
