// Register map of the control unit, from the specification

// Register addresses
localparam logic [15:0] A_ID = 16'h000;
localparam logic [15:0] A_CTRL = 16'h004;
localparam logic [15:0] A_STATUS = 16'h008;
localparam logic [15:0] A_IRQ_STATUS = 16'h00C;
localparam logic [15:0] A_IRQ_ENABLE = 16'h010;
localparam logic [15:0] A_ERR_STATUS = 16'h014;
localparam logic [15:0] A_FRAME_NEXT = 16'h018;
localparam logic [15:0] A_COAL_COUNT = 16'h01C;
localparam logic [15:0] A_COAL_TIMEOUT = 16'h020;
localparam logic [15:0] A_RING_BASE_LO = 16'h024;
localparam logic [15:0] A_RING_BASE_HI = 16'h028;
localparam logic [15:0] A_RING_SIZE = 16'h02C;
localparam logic [15:0] A_RING_HEAD = 16'h030;
localparam logic [15:0] A_RING_TAIL = 16'h034;
localparam logic [15:0] A_TBL_SEL = 16'h038;
localparam logic [15:0] A_TBL_INDEX = 16'h03C;
localparam logic [15:0] A_TBL_DATA = 16'h040;
localparam logic [15:0] A_CNT_FIRST = 16'h080;
localparam logic [15:0] A_CNT_LAST = 16'h0A8;
localparam logic [15:0] A_CLIP_FLAGS = 16'h0AC;
localparam logic [15:0] A_CNT_FORMAT_ERRORS = 16'h0B0;
localparam logic [15:0] A_STT_STATUS = 16'h0C0;
localparam logic [15:0] A_STT_SIG_RC = 16'h0C4;
localparam logic [15:0] A_STT_SIG_DC = 16'h0C8;
localparam logic [15:0] A_STT_SIG_REC = 16'h0CC;
localparam logic [15:0] A_N_TX = 16'h100;
localparam logic [15:0] A_N_LOOP = 16'h104;
localparam logic [15:0] A_N_SAMP = 16'h108;
localparam logic [15:0] A_N_RANGE = 16'h10C;
localparam logic [15:0] A_RECIP_NS = 16'h110;
localparam logic [15:0] A_RANGE_SHIFT = 16'h114;
localparam logic [15:0] A_DOPPLER_SHIFT = 16'h118;
localparam logic [15:0] A_TABLE_SET = 16'h11C;
localparam logic [15:0] A_CFAR_CTRL = 16'h120;
localparam logic [15:0] A_CFAR_SCALE = 16'h124;
localparam logic [15:0] A_DML_TAU1 = 16'h128;
localparam logic [15:0] A_DML_TAU_NOISE = 16'h12C;
localparam logic [15:0] A_DML_TAU2 = 16'h130;
localparam logic [15:0] A_DML_REQ_CAP = 16'h134;
localparam logic [15:0] A_INTF_CTRL = 16'h138;
localparam logic [15:0] A_INTF_THRESHOLD = 16'h13C;
localparam logic [15:0] A_RC_BASE0_LO = 16'h140;
localparam logic [15:0] A_RC_BASE0_HI = 16'h144;
localparam logic [15:0] A_RC_BASE1_LO = 16'h148;
localparam logic [15:0] A_RC_BASE1_HI = 16'h14C;
localparam logic [15:0] A_DC_BASE0_LO = 16'h150;
localparam logic [15:0] A_DC_BASE0_HI = 16'h154;
localparam logic [15:0] A_DC_BASE1_LO = 16'h158;
localparam logic [15:0] A_DC_BASE1_HI = 16'h15C;
localparam logic [15:0] A_CUBE_FORMAT = 16'h160;
localparam logic [15:0] A_MIMO_MODE = 16'h164;
localparam logic [15:0] A_N_DDM = 16'h168;
localparam logic [15:0] A_DDM_WEAK = 16'h16C;
localparam logic [15:0] A_DMLE_CTRL = 16'h170;
localparam logic [15:0] A_DMLE_TAU1 = 16'h174;
localparam logic [15:0] A_DMLE_TAU_NOISE = 16'h178;
localparam logic [15:0] A_DMLE_TAU2 = 16'h17C;
localparam logic [15:0] A_LAST = A_DMLE_TAU2;
localparam logic [15:0] A_TONE_CTRL = 16'h184;
localparam logic [15:0] A_TONE_ALPHA = 16'h188;
localparam logic [15:0] A_TONE_BETA = 16'h18C;
localparam logic [15:0] A_TONE_SEED = 16'h190;
localparam logic [15:0] A_CHECK_CELL = 16'h194;
localparam logic [15:0] A_CHECK_ANGLE = 16'h198;
localparam logic [15:0] A_SIG_CTRL = 16'h19C;
localparam logic [15:0] A_SIG_RC_EXPECT = 16'h1A0;
localparam logic [15:0] A_SIG_DC_EXPECT = 16'h1A4;
localparam logic [15:0] A_SIG_REC_EXPECT = 16'h1A8;
localparam logic [15:0] A_TONE_LAST = A_SIG_REC_EXPECT;
localparam logic [15:0] A_VEL_CTRL = 16'h1C0;
localparam logic [15:0] A_VEL_RHO_EVEN = 16'h1C4;
localparam logic [15:0] A_VEL_RHO_ODD = 16'h1C8;
localparam logic [15:0] A_VEL_MU_EVEN = 16'h1CC;
localparam logic [15:0] A_VEL_MU_ODD = 16'h1D0;
localparam logic [15:0] A_VEL_CAND = 16'h1D4;
localparam logic [15:0] A_VEL_GAIN = 16'h1D8;
localparam logic [15:0] A_VEL_WEAK = 16'h1DC;
localparam logic [15:0] A_VEL_LAST = A_VEL_WEAK;

localparam int unsigned N_WORDS = 'h78;

// ID value and error status bits
localparam logic [31:0] ID_EXP = 32'h4D52_0105;
localparam int ERR_BITS = 10;
localparam logic [31:0] ERR_ALL = 32'h3FF;
localparam int E_FORMAT = 9;

// Interrupt status bits
localparam int IRQ_BITS = 6;
localparam logic [31:0] IRQ_ALL = 32'h3F;
localparam int I_SELFTEST = 5;

// CTRL fields
localparam int CTRL_SELFTEST_BIT = 2;

// Counter order from CNT_FRAMES
localparam int C_FRAMES = 0;
localparam int C_ABORTS = 1;
localparam int C_STALL = 2;
localparam int C_DISCARD = 3;
localparam int C_INTERFERENCE = 4;
localparam int C_LINES = 5;
localparam int C_RANGE_SAT = 6;
localparam int C_DOPPLER_SAT = 7;
localparam int C_RING_ERRORS = 8;
localparam int C_SNAP_ERRORS = 9;
localparam int C_FRAMES_DONE = 10;
localparam int C_FORMAT_ERRORS = 11;
localparam int N_COUNTERS = 12;

// Table lengths in words
localparam int unsigned DIRECTION_WORDS_EXP = 8192;
localparam int unsigned PAIR_WORDS_EXP = 65536;
localparam int unsigned EL_DIRECTION_WORDS_EXP = 1024;
localparam int unsigned EL_PAIR_WORDS_EXP = 4096;

// Elevation DML control fields and element count limits
localparam int DMLE_ENABLE = 0;
localparam int DMLE_LEN_LSB = 8;
localparam int DMLE_LEN_MIN = 3;
localparam int DMLE_LEN_MAX = 8;
localparam logic [31:0] DMLE_CTRL_RESET_EXP = 32'h0800;
localparam logic [31:0] DMLE_TAU1_RESET_EXP = 32'd1311;
localparam logic [31:0] DMLE_TAU_NOISE_RESET_EXP = 32'd304;
localparam logic [31:0] DMLE_TAU2_RESET_EXP = 32'd16384;

// Velocity disambiguation control fields, reset values and limits
localparam int VEL_ENABLE = 0;
localparam int VEL_K_LSB = 8;
localparam int VEL_K_MAX = 15;
localparam logic [31:0] VEL_CTRL_RESET_EXP = 32'h0F00;
localparam logic [31:0] VEL_RHO_RESET_EXP = 32'h4000;
localparam logic [31:0] VEL_CAND_RESET_EXP = 32'h1000;
localparam logic [31:0] VEL_WEAK_RESET_EXP = 32'h0100;
localparam int VEL_RHO_MIN_EXP = 'h2000;
localparam int VEL_RHO_MAX_EXP = 'h7FFF;

// Self-test fields and limits
localparam int TONE_NOISE_LSB = 8;
localparam int TONE_NOISE_MAX_EXP = 16;
localparam int CELL_RANGE_LSB = 0;
localparam int CELL_DOPPLER_LSB = 8;
localparam int CELL_K_LSB = 16;
localparam int CELL_ENABLE_BIT = 31;
localparam int ANGLE_TOL_LSB = 8;
localparam int ANGLE_SNR_LSB = 16;
localparam int TONE_WEIGHT_WORDS_EXP = 192;
localparam int TBL_TONE_WEIGHT_ID = 10;

// Reset values of the tuning registers whose values the datapath sets
localparam logic [31:0] TAU1_RESET_EXP = 32'd1311;
localparam logic [31:0] TAU_NOISE_RESET_EXP = 32'd342;
localparam logic [31:0] TAU2_RESET_EXP = 32'd16384;

typedef struct {
  bit          mapped;
  bit          read_only;
  bit          w1c;
  bit          pending;
  logic [31:0] mask;
  logic [31:0] reset;
} reg_info_t;

// Fields and reset values of one address
function automatic reg_info_t reg_info(input logic [15:0] addr);
  reg_info_t info;
  logic [15:0] a;
  a = {addr[15:2], 2'b00};
  info = '{mapped: 1, read_only: 0, w1c: 0, pending: 0, mask: 32'hFFFF_FFFF, reset: 32'h0};
  case (a)
    A_ID: begin
      info.read_only = 1;
      info.reset = ID_EXP;
    end
    A_CTRL: info.mask = 32'h2;
    A_STATUS: info.read_only = 1;
    A_IRQ_STATUS: begin
      info.w1c  = 1;
      info.mask = IRQ_ALL;
    end
    A_IRQ_ENABLE: info.mask = IRQ_ALL;
    A_ERR_STATUS: begin
      info.w1c  = 1;
      info.mask = ERR_ALL;
    end
    A_FRAME_NEXT: info.read_only = 1;
    A_COAL_COUNT: info.mask = 32'hFFFF;
    A_COAL_TIMEOUT: info.mask = 32'hFF_FFFF;
    A_RING_BASE_LO: info.mask = 32'hFFFF_FFE0;
    A_RING_BASE_HI: info.mask = 32'hFF;
    A_RING_SIZE: begin
      info.mask  = 32'h1F;
      info.reset = 32'd4;
    end
    A_RING_HEAD: info.read_only = 1;
    A_RING_TAIL: ;
    A_TBL_SEL: info.mask = 32'h10F;
    A_TBL_INDEX: info.mask = 32'hFFFF;
    A_TBL_DATA: info.mask = 32'h0;
    A_CLIP_FLAGS: begin
      info.w1c  = 1;
      info.mask = 32'hFFFF;
    end
    A_CNT_FORMAT_ERRORS: info.read_only = 1;
    A_STT_STATUS, A_STT_SIG_RC, A_STT_SIG_DC, A_STT_SIG_REC: info.read_only = 1;
    default: begin
      if (a >= A_CNT_FIRST && a <= A_CNT_LAST) begin
        info.read_only = 1;
      end else if (a >= A_N_TX && a <= A_LAST) begin
        info.pending = 1;
        case (a)
          A_N_TX: begin
            info.mask  = 32'hF;
            info.reset = 32'd12;
          end
          A_N_LOOP: begin
            info.mask  = 32'hFF;
            info.reset = 32'd128;
          end
          A_N_SAMP: begin
            info.mask  = 32'h1FF;
            info.reset = 32'd256;
          end
          A_N_RANGE: begin
            info.mask  = 32'h1FF;
            info.reset = 32'd256;
          end
          A_RECIP_NS: begin
            info.mask  = 32'hFFFF;
            info.reset = 32'd256;
          end
          A_RANGE_SHIFT: begin
            info.mask  = 32'hFF;
            info.reset = 32'hFE;
          end
          A_DOPPLER_SHIFT: begin
            info.mask  = 32'h7F;
            info.reset = 32'h3F;
          end
          A_TABLE_SET: info.mask = 32'h1;
          A_CFAR_CTRL: begin
            info.mask  = 32'h1F0F_F331;
            info.reset = 32'h1208_4110;
          end
          A_CFAR_SCALE: begin
            info.mask  = 32'hFFFF;
            info.reset = 32'h0A00;
          end
          A_DML_TAU1: begin
            info.mask  = 32'hFFFF;
            info.reset = TAU1_RESET_EXP;
          end
          A_DML_TAU_NOISE: begin
            info.mask  = 32'hFFFF;
            info.reset = TAU_NOISE_RESET_EXP;
          end
          A_DML_TAU2: begin
            info.mask  = 32'hFFFF;
            info.reset = TAU2_RESET_EXP;
          end
          A_DML_REQ_CAP: begin
            info.mask  = 32'h1FFF;
            info.reset = 32'd2048;
          end
          A_INTF_CTRL: info.mask = 32'hF01;
          A_INTF_THRESHOLD: info.reset = 32'hFFFF_FFFF;
          A_RC_BASE0_LO, A_RC_BASE1_LO, A_DC_BASE0_LO, A_DC_BASE1_LO: info.mask = 32'hFFFF_F000;
          A_CUBE_FORMAT: info.mask = 32'h1;
          A_MIMO_MODE: info.mask = 32'h1;
          A_N_DDM: begin
            info.mask  = 32'hF;
            info.reset = 32'd1;
          end
          A_DDM_WEAK: begin
            info.mask  = 32'hFFFF;
            info.reset = 32'h0400;
          end
          A_DMLE_CTRL: begin
            info.mask  = 32'hF01;
            info.reset = DMLE_CTRL_RESET_EXP;
          end
          A_DMLE_TAU1: begin
            info.mask  = 32'hFFFF;
            info.reset = DMLE_TAU1_RESET_EXP;
          end
          A_DMLE_TAU_NOISE: begin
            info.mask  = 32'hFFFF;
            info.reset = DMLE_TAU_NOISE_RESET_EXP;
          end
          A_DMLE_TAU2: begin
            info.mask  = 32'hFFFF;
            info.reset = DMLE_TAU2_RESET_EXP;
          end
          default: info.mask = 32'hFF;
        endcase
      end else if (a >= A_TONE_CTRL && a <= A_TONE_LAST) begin
        info.pending = 1;
        case (a)
          A_TONE_CTRL: info.mask = 32'h1F01;
          A_TONE_ALPHA, A_TONE_BETA: info.mask = 32'hFF_FFFF;
          A_CHECK_CELL: info.mask = 32'h801F_7FFF;
          A_CHECK_ANGLE: info.mask = 32'h1FF_FFFF;
          A_SIG_CTRL: info.mask = 32'h7;
          default: ;
        endcase
      end else if (a >= A_VEL_CTRL && a <= A_VEL_LAST) begin
        info.pending = 1;
        info.mask = 32'hFFFF;
        case (a)
          A_VEL_CTRL: begin
            info.mask  = 32'hF01;
            info.reset = VEL_CTRL_RESET_EXP;
          end
          A_VEL_RHO_EVEN, A_VEL_RHO_ODD: info.reset = VEL_RHO_RESET_EXP;
          A_VEL_CAND: info.reset = VEL_CAND_RESET_EXP;
          A_VEL_WEAK: info.reset = VEL_WEAK_RESET_EXP;
          default: ;
        endcase
      end else begin
        info.mapped = 0;
        info.mask   = 32'h0;
      end
    end
  endcase
  return info;
endfunction

function automatic int table_words_exp(input int id);
  case (id)
    0: return 256;
    1: return 128;
    2: return 12;
    3: return 72;
    4: return 192;
    5: return DIRECTION_WORDS_EXP;
    6: return PAIR_WORDS_EXP;
    7: return EL_DIRECTION_WORDS_EXP;
    8: return EL_PAIR_WORDS_EXP;
    10: return TONE_WEIGHT_WORDS_EXP;
    default: return 0;
  endcase
endfunction

// Tables with two sets, each written only while no frame in flight names it
function automatic bit small_table(input int id);
  return id <= 4 || id == TBL_TONE_WEIGHT_ID;
endfunction

// Tables with one copy, written only under ANGLE_HOLD with the angle stage idle
function automatic bit large_table(input int id);
  return id >= 5 && id <= 8;
endfunction

function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction
