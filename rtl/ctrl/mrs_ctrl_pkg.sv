// Register map of the control unit

package mrs_ctrl_pkg;
  import mrs_pkg::*;

  // Word address from byte address bits 15:2
  localparam int unsigned REG_ADDR_W = APB_ADDR_W - 2;

  typedef logic [REG_ADDR_W-1:0] mrs_reg_addr_t;

  function automatic mrs_reg_addr_t reg_word(input int unsigned byte_offset);
    return REG_ADDR_W'(byte_offset >> 2);
  endfunction

  // Control and status
  localparam mrs_reg_addr_t REG_ID = reg_word('h000);
  localparam mrs_reg_addr_t REG_CTRL = reg_word('h004);
  localparam mrs_reg_addr_t REG_STATUS = reg_word('h008);
  localparam mrs_reg_addr_t REG_IRQ_STATUS = reg_word('h00C);
  localparam mrs_reg_addr_t REG_IRQ_ENABLE = reg_word('h010);
  localparam mrs_reg_addr_t REG_ERR_STATUS = reg_word('h014);
  localparam mrs_reg_addr_t REG_FRAME_NEXT = reg_word('h018);
  localparam mrs_reg_addr_t REG_COAL_COUNT = reg_word('h01C);
  localparam mrs_reg_addr_t REG_COAL_TIMEOUT = reg_word('h020);
  localparam mrs_reg_addr_t REG_RING_BASE_LO = reg_word('h024);
  localparam mrs_reg_addr_t REG_RING_BASE_HI = reg_word('h028);
  localparam mrs_reg_addr_t REG_RING_SIZE = reg_word('h02C);
  localparam mrs_reg_addr_t REG_RING_HEAD = reg_word('h030);
  localparam mrs_reg_addr_t REG_RING_TAIL = reg_word('h034);
  localparam mrs_reg_addr_t REG_TBL_SEL = reg_word('h038);
  localparam mrs_reg_addr_t REG_TBL_INDEX = reg_word('h03C);
  localparam mrs_reg_addr_t REG_TBL_DATA = reg_word('h040);

  // Counters, one word each from CNT_FRAMES upwards
  localparam mrs_reg_addr_t REG_CNT_FIRST = reg_word('h080);
  localparam mrs_reg_addr_t REG_CLIP_FLAGS = reg_word('h0AC);
  localparam mrs_reg_addr_t REG_CNT_FORMAT_ERRORS = reg_word('h0B0);

  // Self-test results of the last frame with the tone on
  localparam mrs_reg_addr_t REG_STT_STATUS = reg_word('h0C0);
  localparam mrs_reg_addr_t REG_STT_SIG_RC = reg_word('h0C4);
  localparam mrs_reg_addr_t REG_STT_SIG_DC = reg_word('h0C8);
  localparam mrs_reg_addr_t REG_STT_SIG_REC = reg_word('h0CC);

  localparam int unsigned CNT_FRAMES = 0;
  localparam int unsigned CNT_ABORTS = 1;
  localparam int unsigned CNT_STALL = 2;
  localparam int unsigned CNT_DISCARD = 3;
  localparam int unsigned CNT_INTERFERENCE = 4;
  localparam int unsigned CNT_LINES = 5;
  localparam int unsigned CNT_RANGE_SAT = 6;
  localparam int unsigned CNT_DOPPLER_SAT = 7;
  localparam int unsigned CNT_RING_ERRORS = 8;
  localparam int unsigned CNT_SNAP_ERRORS = 9;
  localparam int unsigned CNT_FRAMES_DONE = 10;
  localparam int unsigned CNT_FORMAT_ERRORS = 11;
  localparam int unsigned CNT_NUM = 12;

  // Counters at consecutive addresses; the format-error counter follows CLIP_FLAGS
  localparam int unsigned CNT_RUN = 11;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned CNT_INDEX_W = $clog2(CNT_NUM);

  // Pending configuration
  localparam mrs_reg_addr_t REG_N_TX = reg_word('h100);
  localparam mrs_reg_addr_t REG_N_LOOP = reg_word('h104);
  localparam mrs_reg_addr_t REG_N_SAMP = reg_word('h108);
  localparam mrs_reg_addr_t REG_N_RANGE = reg_word('h10C);
  localparam mrs_reg_addr_t REG_RECIP_NS = reg_word('h110);
  localparam mrs_reg_addr_t REG_RANGE_SHIFT = reg_word('h114);
  localparam mrs_reg_addr_t REG_DOPPLER_SHIFT = reg_word('h118);
  localparam mrs_reg_addr_t REG_TABLE_SET = reg_word('h11C);
  localparam mrs_reg_addr_t REG_CFAR_CTRL = reg_word('h120);
  localparam mrs_reg_addr_t REG_CFAR_SCALE = reg_word('h124);
  localparam mrs_reg_addr_t REG_DML_TAU1 = reg_word('h128);
  localparam mrs_reg_addr_t REG_DML_TAU_NOISE = reg_word('h12C);
  localparam mrs_reg_addr_t REG_DML_TAU2 = reg_word('h130);
  localparam mrs_reg_addr_t REG_DML_REQ_CAP = reg_word('h134);
  localparam mrs_reg_addr_t REG_INTF_CTRL = reg_word('h138);
  localparam mrs_reg_addr_t REG_INTF_THRESHOLD = reg_word('h13C);
  localparam mrs_reg_addr_t REG_RC_BASE0_LO = reg_word('h140);
  localparam mrs_reg_addr_t REG_RC_BASE0_HI = reg_word('h144);
  localparam mrs_reg_addr_t REG_RC_BASE1_LO = reg_word('h148);
  localparam mrs_reg_addr_t REG_RC_BASE1_HI = reg_word('h14C);
  localparam mrs_reg_addr_t REG_DC_BASE0_LO = reg_word('h150);
  localparam mrs_reg_addr_t REG_DC_BASE0_HI = reg_word('h154);
  localparam mrs_reg_addr_t REG_DC_BASE1_LO = reg_word('h158);
  localparam mrs_reg_addr_t REG_DC_BASE1_HI = reg_word('h15C);
  localparam mrs_reg_addr_t REG_CUBE_FORMAT = reg_word('h160);
  localparam mrs_reg_addr_t REG_MIMO_MODE = reg_word('h164);
  localparam mrs_reg_addr_t REG_N_DDM = reg_word('h168);
  localparam mrs_reg_addr_t REG_DDM_WEAK = reg_word('h16C);
  localparam mrs_reg_addr_t REG_DMLE_CTRL = reg_word('h170);
  localparam mrs_reg_addr_t REG_DMLE_TAU1 = reg_word('h174);
  localparam mrs_reg_addr_t REG_DMLE_TAU_NOISE = reg_word('h178);
  localparam mrs_reg_addr_t REG_DMLE_TAU2 = reg_word('h17C);

  // Pending configuration of the injected-tone self-test
  localparam mrs_reg_addr_t REG_TONE_CTRL = reg_word('h184);
  localparam mrs_reg_addr_t REG_TONE_ALPHA = reg_word('h188);
  localparam mrs_reg_addr_t REG_TONE_BETA = reg_word('h18C);
  localparam mrs_reg_addr_t REG_TONE_SEED = reg_word('h190);
  localparam mrs_reg_addr_t REG_CHECK_CELL = reg_word('h194);
  localparam mrs_reg_addr_t REG_CHECK_ANGLE = reg_word('h198);
  localparam mrs_reg_addr_t REG_SIG_CTRL = reg_word('h19C);
  localparam mrs_reg_addr_t REG_SIG_RC_EXPECT = reg_word('h1A0);
  localparam mrs_reg_addr_t REG_SIG_DC_EXPECT = reg_word('h1A4);
  localparam mrs_reg_addr_t REG_SIG_REC_EXPECT = reg_word('h1A8);

  // Pending configuration of velocity disambiguation
  localparam mrs_reg_addr_t REG_VEL_CTRL = reg_word('h1C0);
  localparam mrs_reg_addr_t REG_VEL_RHO_EVEN = reg_word('h1C4);
  localparam mrs_reg_addr_t REG_VEL_RHO_ODD = reg_word('h1C8);
  localparam mrs_reg_addr_t REG_VEL_MU_EVEN = reg_word('h1CC);
  localparam mrs_reg_addr_t REG_VEL_MU_ODD = reg_word('h1D0);
  localparam mrs_reg_addr_t REG_VEL_CAND = reg_word('h1D4);
  localparam mrs_reg_addr_t REG_VEL_GAIN = reg_word('h1D8);
  localparam mrs_reg_addr_t REG_VEL_WEAK = reg_word('h1DC);

  // Fixed values
  localparam logic [31:0] BLOCK_ID = 32'h4D52_0105;

  // CTRL fields
  localparam int unsigned CTRL_COMMIT = 0;
  localparam int unsigned CTRL_ANGLE_HOLD = 1;
  localparam int unsigned CTRL_SELFTEST = 2;

  // CUBE_FORMAT fields
  localparam int unsigned CUBE_FORMAT_BFP = 0;

  // MIMO_MODE fields
  localparam int unsigned MIMO_MODE_DDM = 0;

  // DMLE_CTRL fields
  localparam int unsigned DMLE_CTRL_ENABLE = 0;
  localparam int unsigned DMLE_CTRL_LEN = 8;

  // VEL_CTRL fields
  localparam int unsigned VEL_CTRL_ENABLE = 0;
  localparam int unsigned VEL_CTRL_K = 8;

  // TONE_CTRL fields
  localparam int unsigned TONE_CTRL_ADD = 0;
  localparam int unsigned TONE_CTRL_NOISE = 8;

  // CHECK_CELL fields
  localparam int unsigned CHECK_CELL_RANGE = 0;
  localparam int unsigned CHECK_CELL_DOPPLER = 8;
  localparam int unsigned CHECK_CELL_K = 16;
  localparam int unsigned CHECK_CELL_ENABLE = 31;

  // CHECK_ANGLE fields
  localparam int unsigned CHECK_ANGLE_AZ = 0;
  localparam int unsigned CHECK_ANGLE_TOL = 8;
  localparam int unsigned CHECK_ANGLE_SNR = 16;

  // A tone-cell wrap count of -16 has no positive counterpart, so a commit refuses it
  localparam logic signed [VEL_KS_W-1:0] CHECK_K_REFUSED = -5'sd16;

  // STATUS fields
  localparam int unsigned ST_CONFIGURED = 0;
  localparam int unsigned ST_ARMED = 1;
  localparam int unsigned ST_ACQ_BUSY = 2;
  localparam int unsigned ST_DOPPLER_BUSY = 3;
  localparam int unsigned ST_DETECT_BUSY = 4;
  localparam int unsigned ST_ANGLE_BUSY = 5;
  localparam int unsigned ST_RING_FULL = 6;
  localparam int unsigned ST_SET0_IN_USE = 7;
  localparam int unsigned ST_SET1_IN_USE = 8;
  localparam int unsigned ST_RC0_OWNER = 16;
  localparam int unsigned ST_RC1_OWNER = 18;
  localparam int unsigned ST_DC0_OWNER = 20;
  localparam int unsigned ST_DC1_OWNER = 22;

  // TBL_SEL fields
  localparam int unsigned TBL_SEL_SET = 8;

  // Ring base register LO holds address bits 31:5
  localparam int unsigned RING_BASE_LSB = $clog2(RING_ENTRY_BYTES);

  // Table lengths in words
  localparam int unsigned TBL_WORDS_W = TBL_INDEX_W + 1;
  localparam int unsigned RANGE_WINDOW_WORDS = 256;
  localparam int unsigned DOPPLER_WINDOW_WORDS = 128;
  localparam int unsigned PHASE_STEP_WORDS = 12;
  localparam int unsigned CHANNEL_MAP_WORDS = 72;
  localparam int unsigned CALIBRATION_WORDS = 192;
  localparam int unsigned EL_DIRECTION_WORDS = 1_024;
  localparam int unsigned EL_PAIR_WORDS = 4_096;
  localparam int unsigned TONE_WEIGHT_WORDS = N_CH;

  // Geometry limits
  localparam int unsigned N_TX_MIN = 1;
  localparam int unsigned N_LOOP_MIN = 1;
  localparam int unsigned N_SAMP_MIN = 2;
  localparam int unsigned N_RANGE_MIN = 2;
  localparam int unsigned N_DDM_MIN = 1;
  localparam int unsigned DMLE_LEN_MIN = EL_LEN_MIN;
  localparam int unsigned DMLE_LEN_MAX = N_EL;

  // Reset values of the pending set
  localparam logic [31:0] CFAR_CTRL_RESET = 32'h1208_4110;
  localparam logic [7:0] RANGE_SHIFT_RESET = 8'hFE;
  localparam logic [6:0] DOPPLER_SHIFT_RESET = 7'h3F;
  localparam logic [15:0] CFAR_SCALE_RESET = 16'h0A00;
  localparam logic [15:0] DML_TAU1_RESET = 16'd1311;
  localparam logic [15:0] DML_TAU_NOISE_RESET = 16'd342;
  localparam logic [15:0] DML_TAU2_RESET = 16'd16384;
  localparam logic [12:0] DML_REQ_CAP_RESET = 13'd2048;
  localparam logic [3:0] N_DDM_RESET = 4'd1;
  localparam logic [DDM_WEAK_W-1:0] DDM_WEAK_RESET = 16'h0400;
  localparam logic [EL_LEN_W-1:0] DMLE_LEN_RESET = 4'd8;
  localparam logic [15:0] DMLE_TAU1_RESET = 16'd1311;
  localparam logic [15:0] DMLE_TAU_NOISE_RESET = 16'd304;
  localparam logic [15:0] DMLE_TAU2_RESET = 16'd16384;
  localparam logic [VEL_K_W-1:0] VEL_K_RESET = 4'd15;
  localparam logic [VEL_RHO_W-1:0] VEL_RHO_RESET = 16'h4000;
  localparam logic [VEL_MARGIN_W-1:0] VEL_CAND_RESET = 16'h1000;
  localparam logic [VEL_MARGIN_W-1:0] VEL_WEAK_RESET = 16'h0100;

endpackage
