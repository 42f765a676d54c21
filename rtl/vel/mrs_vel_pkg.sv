// Velocity disambiguation definitions

package mrs_vel_pkg;
  import mrs_pkg::*;

  // Kept map: four entries per word, four groups of eight 256-word banks
  localparam int unsigned ROWS_W = RANGE_W + 1;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned KEPT_WORD_W = LANES * NCI_W;
  localparam int unsigned COL_WORD_W = DOPPLER_W - LANE_W;
  localparam int unsigned KEPT_ADDR_W = RANGE_W + COL_WORD_W;
  localparam int unsigned BANK_DEPTH = 256;
  localparam int unsigned GROUP_W = 2;
  localparam int unsigned GROUPS = 2 ** GROUP_W;
  localparam int unsigned GROUP_BANKS = 8;
  localparam int unsigned KEPT_LATENCY = 3;

  // Hypothesis arithmetic
  localparam int unsigned RHO_S_W = VEL_RHO_W + 1;
  localparam int unsigned RHO_P_W = RHO_S_W + DOPPLER_FULL_W;
  localparam int unsigned MU_P_W = VEL_MU_W + DOPPLER_FULL_W;
  localparam int unsigned MU_ROUND_W = MU_P_W - VEL_MU_FRAC;
  localparam int unsigned SHIFT_ROW_W = MU_ROUND_W + 1;
  localparam int unsigned THRESH_W = NCI_W + 1;
  localparam int unsigned DIFF_W = NCI_W + 2;
  localparam int unsigned SCORE_W = NCI_W + 1;

  // One hypothesis beside its kept-map read
  typedef struct packed {
    logic                       first;
    logic                       last;
    logic                       tone;
    logic                       in_range;
    logic signed [VEL_KS_W-1:0] k;
    logic [THRESH_W-1:0]        threshold;
    logic signed [DIFF_W-1:0]   offset;
  } mrs_vel_hyp_t;

endpackage
