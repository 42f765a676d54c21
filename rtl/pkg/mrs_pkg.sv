// Motueka-RSP shared definitions

package mrs_pkg;

  // Array and frame geometry
  localparam int unsigned N_RX = 16;
  localparam int unsigned N_TX_MAX = 12;
  localparam int unsigned N_CH = N_RX * N_TX_MAX;
  localparam int unsigned N_LOOP_MAX = 128;
  localparam int unsigned N_SAMP_MAX = 256;
  localparam int unsigned N_RANGE_MAX = 256;
  localparam int unsigned N_DOPPLER = 128;
  localparam int unsigned N_BLOCK_MAX = N_RANGE_MAX / 2;
  localparam int unsigned N_AZ = 64;
  localparam int unsigned N_EL = 8;
  localparam int unsigned N_STEER = 256;
  localparam int unsigned N_EL_STEER = 64;
  localparam int unsigned DET_MAX = 4096;

  localparam int unsigned RX_W = 4;
  localparam int unsigned TX_W = 4;
  localparam int unsigned LOOP_W = 7;
  localparam int unsigned SAMP_IDX_W = 8;
  localparam int unsigned RANGE_W = 8;
  localparam int unsigned BLOCK_W = 7;
  localparam int unsigned DOPPLER_W = 7;
  localparam int unsigned CH_W = 8;
  localparam int unsigned STEER_W = 8;
  localparam int unsigned EL_STEER_W = 6;
  localparam int unsigned FRAME_W = 16;
  localparam int unsigned SEQ_W = 13;
  localparam int unsigned DET_IDX_W = 12;
  localparam int unsigned DET_CNT_W = 16;

  // Samples
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned COND_W = SAMPLE_W + 1;
  localparam int unsigned CAL_W = 20;
  localparam int unsigned CAL_FRAC = 2;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } mrs_cplx16_t;

  // Mean-free sample from ingest, one bit wider than the stream, so that DC
  // removal never clips a full-scale input
  typedef struct packed {
    logic signed [COND_W-1:0] q;
    logic signed [COND_W-1:0] i;
  } mrs_cond_t;

  typedef struct packed {
    logic signed [CAL_W-1:0] q;
    logic signed [CAL_W-1:0] i;
  } mrs_cplx_cal_t;

  // AXI4 master
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned MAX_RD_OUTSTANDING = 32;
  localparam int unsigned MAX_WR_OUTSTANDING = 32;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // AXI IDs of the memory clients
  localparam logic [AXI_ID_W-1:0] ID_RC_WRITE = 4'd0;
  localparam logic [AXI_ID_W-1:0] ID_TILE_READ = 4'd1;
  localparam logic [AXI_ID_W-1:0] ID_DC_WRITE = 4'd2;
  localparam logic [AXI_ID_W-1:0] ID_SNAP_READ = 4'd3;
  localparam logic [AXI_ID_W-1:0] ID_RING_WRITE = 4'd4;

  // AXI4-Stream input
  localparam int unsigned AXIS_DATA_W = 64;
  localparam int unsigned AXIS_USER_W = 16;

  typedef struct packed {
    logic                  frame_start;
    logic [LOOP_W-1:0]     loop;
    logic [TX_W-1:0]       tx;
    logic [RX_W-1:0]       rx;
  } mrs_tuser_t;

  // APB
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;

  // Memory layout
  localparam int unsigned RC_UNIT_BYTES = 128;
  localparam int unsigned RC_TILE_BYTES = RC_UNIT_BYTES * N_LOOP_MAX;
  localparam int unsigned DC_UNIT_BYTES = 128;
  localparam int unsigned SNAP_BYTES = N_CH * 4;
  localparam int unsigned RING_ENTRY_BYTES = 32;
  localparam int unsigned CUBE_BYTES = 25_165_824;
  localparam int unsigned BASE_LSB = 12;
  localparam int unsigned DC_GROUP_CH = 32;
  localparam int unsigned DC_GROUPS = N_CH / DC_GROUP_CH;
  localparam int unsigned RING_SIZE_LOG_MIN = 4;
  localparam int unsigned RING_SIZE_LOG_MAX = 16;

  // Buffers and their owners
  typedef enum logic [1:0] {
    OWNER_FREE = 2'd0,
    OWNER_INGEST = 2'd1,
    OWNER_DOPPLER = 2'd2,
    OWNER_ANGLE = 2'd3
  } mrs_owner_e;

  // Table identifiers at the table access port
  localparam int unsigned TBL_ID_W = 4;
  localparam logic [TBL_ID_W-1:0] TBL_RANGE_WINDOW = 4'd0;
  localparam logic [TBL_ID_W-1:0] TBL_DOPPLER_WINDOW = 4'd1;
  localparam logic [TBL_ID_W-1:0] TBL_PHASE_STEP = 4'd2;
  localparam logic [TBL_ID_W-1:0] TBL_CHANNEL_MAP = 4'd3;
  localparam logic [TBL_ID_W-1:0] TBL_CALIBRATION = 4'd4;
  localparam logic [TBL_ID_W-1:0] TBL_DIRECTION = 4'd5;
  localparam logic [TBL_ID_W-1:0] TBL_PAIR = 4'd6;
  localparam logic [TBL_ID_W-1:0] TBL_EL_DIRECTION = 4'd7;
  localparam logic [TBL_ID_W-1:0] TBL_EL_PAIR = 4'd8;
  localparam logic [TBL_ID_W-1:0] TBL_TONE_WEIGHT = 4'd10;
  localparam int unsigned TBL_INDEX_W = 16;

  // Doppler-division MIMO: sub-band count in N_TX, transmitters in N_DDM
  localparam int unsigned DDM_M_MIN = 2;
  localparam int unsigned DDM_TW_W = 18;
  localparam int unsigned DDM_TW_FRAC = 16;
  localparam int unsigned DDM_SUM_W = 37;
  localparam int unsigned DDM_OUT_BITS = 14;
  localparam int unsigned DDM_EXP_W = 5;
  localparam int unsigned DDM_WEAK_W = 16;
  localparam int unsigned DDM_WEAK_FRAC = 8;
  localparam int unsigned DDM_POWER_W = 34;
  localparam int unsigned DDM_EMPTY_W = 37;
  localparam int unsigned DOPPLER_FULL_W = 12;

  // Elevation DML: populated elements of the subarray, 3 to 8
  localparam int unsigned EL_LEN_W = 4;
  localparam int unsigned EL_LEN_MIN = 3;

  // Velocity disambiguation: wrap counts -K to K, rho and mu per frame parity
  localparam int unsigned VEL_K_W = 4;
  localparam int unsigned VEL_KS_W = 5;
  localparam int unsigned VEL_RHO_W = 16;
  localparam int unsigned VEL_RHO_FRAC = 14;
  localparam int unsigned VEL_MU_W = 16;
  localparam int unsigned VEL_MU_FRAC = 16;
  localparam int unsigned VEL_MARGIN_W = 16;
  localparam logic [VEL_RHO_W-1:0] VEL_RHO_MIN = 16'h2000;
  localparam logic [VEL_RHO_W-1:0] VEL_RHO_MAX = 16'h7FFF;

  // SNR in log2 units with four fraction bits
  localparam int unsigned SNR_W = 9;
  localparam int unsigned SNR_FRAC = 4;

  // Injected-tone self-test: phase in 2^-24 turns, noise of 0 to 16 bits
  localparam int unsigned TONE_PHASE_W = 24;
  localparam int unsigned TONE_NOISE_W = 5;
  localparam int unsigned TONE_NOISE_MAX = 16;
  localparam int unsigned TONE_SEED_W = 32;
  localparam int unsigned TONE_SUM_W = 18;
  localparam int unsigned TONE_BEAT_W = SAMP_IDX_W - 1;
  localparam int unsigned TONE_LATENCY = 17;
  localparam int unsigned SIG_W = 32;
  localparam int unsigned SIG_NUM = 3;
  localparam int unsigned SIG_RC = 0;
  localparam int unsigned SIG_DC = 1;
  localparam int unsigned SIG_REC = 2;

  // Frame configuration, one copy each for pending, active and the two slot contexts
  typedef struct packed {
    logic                       generated;
    logic [FRAME_W-1:0]         stream_count;
    logic                       tone_add;
    logic [TONE_NOISE_W-1:0]    tone_noise;
    logic [TONE_PHASE_W-1:0]    tone_alpha;
    logic [TONE_PHASE_W-1:0]    tone_beta;
    logic [TONE_SEED_W-1:0]     tone_seed;
    logic                       check_cell;
    logic [RANGE_W-1:0]         check_range;
    logic [DOPPLER_W-1:0]       check_doppler;
    logic signed [VEL_KS_W-1:0] check_k;
    logic [SNR_W-1:0]           check_snr;
    logic [STEER_W-1:0]         check_az;
    logic [STEER_W-1:0]         check_az_tol;
    logic [SIG_NUM-1:0]         sig_enable;
    logic [SIG_NUM-1:0][SIG_W-1:0] sig_expected;
    logic                     vel;
    logic [VEL_K_W-1:0]       vel_k;
    logic [VEL_RHO_W-1:0]     vel_rho_even;
    logic [VEL_RHO_W-1:0]     vel_rho_odd;
    logic [VEL_MU_W-1:0]      vel_mu_even;
    logic [VEL_MU_W-1:0]      vel_mu_odd;
    logic [VEL_MARGIN_W-1:0]  vel_cand;
    logic [VEL_MARGIN_W-1:0]  vel_gain;
    logic [VEL_MARGIN_W-1:0]  vel_weak;
    logic                     dmle;
    logic [EL_LEN_W-1:0]      dmle_len;
    logic [15:0]              dmle_tau1;
    logic [15:0]              dmle_tau_noise;
    logic [15:0]              dmle_tau2;
    logic                     ddm;
    logic [3:0]               n_ddm;
    logic [DDM_WEAK_W-1:0]    ddm_weak;
    logic                     cube_bfp;
    logic [3:0]               n_tx;
    logic [7:0]               n_loop;
    logic [8:0]               n_samp;
    logic [8:0]               n_range;
    logic [15:0]              recip_ns;
    logic [7:0]               range_shift;
    logic [6:0]               doppler_shift;
    logic                     table_set;
    logic                     cfar_os;
    logic [1:0]               cfar_guard_range;
    logic [1:0]               cfar_guard_doppler;
    logic [3:0]               cfar_train_range;
    logic [3:0]               cfar_train_doppler;
    logic [4:0]               cfar_os_k;
    logic [15:0]              cfar_scale;
    logic [15:0]              dml_tau1;
    logic [15:0]              dml_tau_noise;
    logic [15:0]              dml_tau2;
    logic [12:0]              dml_req_cap;
    logic                     intf_enable;
    logic [31:0]              intf_threshold;
    logic [3:0]               intf_taper;
    logic [AXI_ADDR_W-1:BASE_LSB] rc_base0;
    logic [AXI_ADDR_W-1:BASE_LSB] rc_base1;
    logic [AXI_ADDR_W-1:BASE_LSB] dc_base0;
    logic [AXI_ADDR_W-1:BASE_LSB] dc_base1;
  } mrs_cfg_t;

  // Per-frame status, cleared at the frame's start and read by the writer for the summary
  typedef struct packed {
    logic        format_error;
    logic        aborted;
    logic        tile_read_error;
    logic        cube_write_error;
    logic        range_overflow;
    logic        doppler_overflow;
    logic [15:0] range_overflow_count;
    logic [15:0] doppler_overflow_count;
  } mrs_fstat_t;

  // Samples from ingest to the range FFT, one per cycle
  typedef struct packed {
    mrs_cond_t            sample;
    logic [SAMP_IDX_W-1:0] index;
    logic [RX_W-1:0]      rx;
    logic [TX_W-1:0]      tx;
    logic [LOOP_W-1:0]    loop;
    logic                 slot;
    logic                 line_last;
    logic                 frame_end;
    logic                 aborted;
  } mrs_smp_t;

  // Logical memory transfer; each client uses the fields of its own kind
  typedef struct packed {
    logic                 slot;
    logic [BLOCK_W-1:0]   block;
    logic [TX_W-1:0]      tx;
    logic [LOOP_W-1:0]    loop;
    logic [RANGE_W-1:0]   range;
    logic [DOPPLER_W-1:0] doppler;
    logic [2:0]           group;
    logic [15:0]          entry;
    logic [3:0]           tag;
  } mrs_mreq_t;

  // Block-floating-point cube format: 16 receivers of one slot at one cell in one beat
  localparam int unsigned BFP_MANT_W = 7;
  localparam int unsigned BFP_EXP_W = 4;
  localparam int unsigned BFP_FRAC_W = 3;
  localparam int unsigned BFP_EXP_MAX = 9;
  localparam int unsigned BFP_RESERVED_W = 25;
  localparam int unsigned BFP_RECIP_W = 22;
  localparam int unsigned BFP_RECIP_SHIFT = 24;
  localparam int unsigned BFP_PAIRS_MAX = N_TX_MAX / 2;
  localparam int unsigned BFP_GROUP_SLOTS = 4;
  localparam int unsigned BFP_GROUPS_MAX = N_TX_MAX / BFP_GROUP_SLOTS;
  localparam int unsigned BFP_SNAP_BYTES = N_TX_MAX * AXI_BEAT_BYTES;
  localparam int unsigned BFP_UNITS_PER_PAGE = 4096 / RC_UNIT_BYTES;

  typedef struct packed {
    logic signed [BFP_MANT_W-1:0] q;
    logic signed [BFP_MANT_W-1:0] i;
  } mrs_bfp_mant_t;

  typedef struct packed {
    mrs_bfp_mant_t [N_RX-1:0]  mant;
    logic [BFP_RESERVED_W-1:0] reserved;
    logic [BFP_FRAC_W-1:0]     frac;
    logic [BFP_EXP_W-1:0]      exp;
  } mrs_bfp_block_t;

  // Reciprocals ceil(2^24 / (8 + f)) of the encoder's divide
  localparam logic [BFP_RECIP_W-1:0] BFP_RECIP[8] = '{
      22'd2097152,
      22'd1864136,
      22'd1677722,
      22'd1525202,
      22'd1398102,
      22'd1290556,
      22'd1198373,
      22'd1118482
  };

  localparam int unsigned RC_UNIT_BEATS = RC_UNIT_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned TILE_BEATS = RC_TILE_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned DC_UNIT_BEATS = DC_UNIT_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned SNAP_BEATS = SNAP_BYTES / AXI_BEAT_BYTES;

  // NCI map entry: 16-bit floating value, exponent above mantissa
  localparam int unsigned NCI_W = 16;
  localparam int unsigned NCI_EXP_W = 5;
  localparam int unsigned NCI_MANT_W = 11;
  localparam int unsigned NCI_ADDR_W = RANGE_W + DOPPLER_W;

  // Detection list entry
  typedef struct packed {
    logic [RANGE_W-1:0]   range;
    logic [DOPPLER_W-1:0] doppler;
    logic [SNR_W-1:0]     snr;
    logic [NCI_W-1:0]     noise;
  } mrs_det_t;

  // Velocity disambiguation result of one list entry; zero with the feature off
  typedef struct packed {
    logic                        resolved;
    logic                        weak_rival;
    logic signed [VEL_KS_W-1:0]  k;
  } mrs_vel_res_t;

  // Disambiguation request: one list entry with its own map entry
  typedef struct packed {
    logic [RANGE_W-1:0]   range;
    logic [DOPPLER_W-1:0] doppler;
    logic [NCI_W-1:0]     noise;
    logic [NCI_W-1:0]     entry;
  } mrs_vel_req_t;

  // Dilation pass: one NCI map cell in scan order
  typedef struct packed {
    logic [RANGE_W-1:0]   range;
    logic [DOPPLER_W-1:0] doppler;
    logic [NCI_W-1:0]     value;
    logic                 last;
  } mrs_vel_cell_t;

  // Detection stream: entries in list order, then one end marker. The end
  // marker's vel_no_map is set for a frame with the feature on and no usable kept
  // map, and its tone_dropped when the list overflow dropped the tone cell
  typedef struct packed {
    logic                 is_end;
    logic                 tone_dropped;
    logic                 vel_no_map;
    mrs_vel_res_t         vel;
    mrs_det_t             det;
    logic [DET_CNT_W-1:0] total;
    logic [DET_CNT_W-1:0] drops;
  } mrs_det_msg_t;

  // Demultiplexer result of one DDM detection; zero in TDM, and only doppler_full set for a failed snapshot
  typedef struct packed {
    logic                             weak_rotation;
    logic [TX_W-1:0]                  rotation;
    logic signed [DDM_EXP_W-1:0]      exp;
    logic signed [DOPPLER_FULL_W-1:0] doppler_full;
  } mrs_ddm_res_t;

  // Per-detection data from snapshot fetch to the writer
  typedef struct packed {
    logic                 is_end;
    logic                 tone_dropped;
    logic                 vel_no_map;
    mrs_vel_res_t         vel;
    mrs_det_t             det;
    mrs_ddm_res_t         ddm;
    logic                 format_error;
    logic                 read_error;
    logic [DET_CNT_W-1:0] total;
    logic [DET_CNT_W-1:0] drops;
  } mrs_meta_t;

  // Calibrated snapshot element; index 0 to 63 is the azimuth row, 64 to 71 the elevation subarray
  typedef struct packed {
    mrs_cplx_cal_t        value;
    logic [6:0]           index;
    logic                 last;
    logic                 read_error;
    logic [NCI_W-1:0]     noise;
    logic signed [DDM_EXP_W-1:0] ddm_exp;
  } mrs_elem_t;

  localparam int unsigned FRAC_W = 8;

  // Coarse beamformer result
  typedef struct packed {
    logic [5:0]              az_beam;
    logic [2:0]              el_beam;
    logic signed [FRAC_W-1:0] el_frac;
    logic [SNR_W-1:0]        beam_snr;
  } mrs_bf_res_t;

  // Single-target DML result
  typedef struct packed {
    logic [STEER_W-1:0]       index;
    logic signed [FRAC_W-1:0] frac;
    logic                     edge_hit;
    logic                     requested;
    logic                     capped;
  } mrs_dml1_res_t;

  // Elevation DML result; zero for a detection that is not computed
  typedef struct packed {
    logic [1:0]               count;
    logic [EL_STEER_W-1:0]    index;
    logic signed [FRAC_W-1:0] frac;
    logic [EL_STEER_W-1:0]    index2;
    logic                     edge_hit;
  } mrs_dmle_res_t;

  // Product link between the two DML units
  localparam int unsigned DML_SLOTS = 8;
  localparam int unsigned DML_SLOT_W = 3;
  localparam int unsigned DML_R_W = 18;
  localparam int unsigned DML_P_W = 32;

  typedef struct packed {
    logic signed [DML_R_W-1:0] q;
    logic signed [DML_R_W-1:0] i;
  } mrs_dml_prod_t;

  typedef struct packed {
    logic [DML_SLOT_W-1:0] slot;
    logic [DML_P_W-1:0]    energy;
    logic [DML_P_W-1:0]    residual;
  } mrs_dml_req_t;

  // Two-target DML result, in request order
  typedef struct packed {
    logic                 two;
    logic [STEER_W-1:0]   index_a;
    logic [STEER_W-1:0]   index_b;
  } mrs_dml2_res_t;

  // Descriptor ring entry kinds
  localparam logic [1:0] KIND_RECORD = 2'b01;
  localparam logic [1:0] KIND_SUMMARY = 2'b10;

  // Record flags
  localparam int unsigned RF_EDGE = 0;
  localparam int unsigned RF_READ_ERROR = 1;
  localparam int unsigned RF_REQUESTED = 2;
  localparam int unsigned RF_CAPPED = 3;
  localparam int unsigned RF_OVERFLOW = 4;
  localparam int unsigned RF_TILE_ERROR = 5;
  localparam int unsigned RF_FORMAT_ERROR = 6;
  localparam int unsigned RF_WEAK_ROTATION = 7;

  typedef struct packed {
    logic [30:0]              reserved;
    logic                     generated;
    logic                     vel_weak;
    logic                     vel_resolved;
    logic [EL_STEER_W-1:0]    el_index2;
    logic signed [FRAC_W-1:0] el_dml_frac;
    logic [1:0]               reserved_el_index;
    logic [EL_STEER_W-1:0]    el_index;
    logic [4:0]               reserved_el_count;
    logic                     el_edge;
    logic [1:0]               el_count;
    logic [2:0]               reserved_ddm;
    logic signed [DDM_EXP_W-1:0] ddm_exp;
    logic [3:0]               reserved_exp;
    logic [TX_W-1:0]          rotation;
    logic [3:0]               reserved_rotation;
    logic signed [DOPPLER_FULL_W-1:0] doppler_full;
    logic [NCI_W-1:0]         noise;
    logic [6:0]               reserved_cfar;
    logic [SNR_W-1:0]         cfar_snr;
    logic [6:0]               reserved_beam;
    logic [SNR_W-1:0]         beam_snr;
    logic signed [FRAC_W-1:0] el_frac;
    logic [4:0]               reserved_el;
    logic [2:0]               el_beam;
    logic [7:0]               reserved_az2;
    logic [STEER_W-1:0]       az_index2;
    logic signed [FRAC_W-1:0] az_frac;
    logic [STEER_W-1:0]       az_index;
    logic [7:0]               flags;
    logic [5:0]               reserved_count;
    logic [1:0]               count;
    logic                     reserved_doppler;
    logic [DOPPLER_W-1:0]     doppler;
    logic [RANGE_W-1:0]       range;
    logic [1:0]               kind;
    logic                     reserved_seq;
    logic [SEQ_W-1:0]         seq;
    logic [FRAME_W-1:0]       frame;
  } mrs_record_t;

  // Summary flags
  localparam int unsigned SF_ABORTED = 0;
  localparam int unsigned SF_TILE_ERROR = 1;
  localparam int unsigned SF_CUBE_WRITE_ERROR = 2;
  localparam int unsigned SF_RANGE_OVERFLOW = 3;
  localparam int unsigned SF_DOPPLER_OVERFLOW = 4;
  localparam int unsigned SF_LIST_OVERFLOW = 5;
  localparam int unsigned SF_CAPPED = 6;
  localparam int unsigned SF_READ_ERROR = 7;

  // Self-test check outcomes in the summary and the status register
  localparam int unsigned SIG_OUT_W = 2;
  localparam logic [SIG_OUT_W-1:0] SIG_OFF = 2'd0;
  localparam logic [SIG_OUT_W-1:0] SIG_PASSED = 2'd1;
  localparam logic [SIG_OUT_W-1:0] SIG_FAILED = 2'd2;
  localparam logic [SIG_OUT_W-1:0] SIG_ABORTED = 2'd3;
  localparam int unsigned CELL_OUT_W = 3;
  localparam logic [CELL_OUT_W-1:0] CELL_OFF = 3'd0;
  localparam logic [CELL_OUT_W-1:0] CELL_PASSED = 3'd1;
  localparam logic [CELL_OUT_W-1:0] CELL_FAILED = 3'd2;
  localparam logic [CELL_OUT_W-1:0] CELL_ABORTED = 3'd3;
  localparam logic [CELL_OUT_W-1:0] CELL_DROPPED = 3'd4;

  typedef struct packed {
    logic [36:0]          reserved;
    logic [CELL_OUT_W-1:0] cell_check;
    logic [1:0]           reserved_sig;
    logic [SIG_NUM-1:0][SIG_OUT_W-1:0] sig_check;
    logic [2:0]           reserved_stt;
    logic [SEQ_W-1:0]     vel_resolved;
    logic [2:0]           reserved_vel;
    logic [SEQ_W-1:0]     el_pairs;
    logic [15:0]          read_errors;
    logic [15:0]          doppler_overflow_count;
    logic [15:0]          range_overflow_count;
    logic                 selftest_failed;
    logic                 generated;
    logic                 tone;
    logic                 vel_no_map;
    logic                 vel;
    logic                 dmle;
    logic                 ddm;
    logic                 format_error;
    logic [7:0]           flags;
    logic [2:0]           reserved_req;
    logic [SEQ_W-1:0]     requests;
    logic [15:0]          failed_writes;
    logic [15:0]          drops;
    logic [15:0]          total;
    logic [2:0]           reserved_records;
    logic [SEQ_W-1:0]     records;
    logic [1:0]           kind;
    logic                 reserved_seq;
    logic [SEQ_W-1:0]     seq;
    logic [FRAME_W-1:0]   frame;
  } mrs_summary_t;

  // Interrupt status bits
  localparam int unsigned IRQ_RECORDS = 0;
  localparam int unsigned IRQ_FRAME_DONE = 1;
  localparam int unsigned IRQ_ABORT = 2;
  localparam int unsigned IRQ_ERROR = 3;
  localparam int unsigned IRQ_RING_FULL = 4;
  localparam int unsigned IRQ_SELFTEST = 5;
  localparam int unsigned IRQ_W = 6;

  // Error status bits
  localparam int unsigned ERR_LINE = 0;
  localparam int unsigned ERR_TILE_READ = 1;
  localparam int unsigned ERR_CUBE_WRITE = 2;
  localparam int unsigned ERR_RING_WRITE = 3;
  localparam int unsigned ERR_SNAP_READ = 4;
  localparam int unsigned ERR_OWNER = 5;
  localparam int unsigned ERR_RANGE_OVERFLOW = 6;
  localparam int unsigned ERR_DOPPLER_OVERFLOW = 7;
  localparam int unsigned ERR_LIST_OVERFLOW = 8;
  localparam int unsigned ERR_FORMAT = 9;
  localparam int unsigned ERR_W = 10;

  // Tone samples of one beat: request from ingest, sums of tone and noise back
  typedef struct packed {
    logic                   slot;
    logic [LOOP_W-1:0]      loop;
    logic [TX_W-1:0]        tx;
    logic [RX_W-1:0]        rx;
    logic [TONE_BEAT_W-1:0] beat;
    logic                   first;
  } mrs_tone_req_t;

  typedef struct packed {
    logic signed [TONE_SUM_W-1:0] q;
    logic signed [TONE_SUM_W-1:0] i;
  } mrs_tone_sum_t;

  typedef mrs_tone_sum_t [1:0] mrs_tone_pair_t;

  // Self-test status of a frame with the tone on, as STT_STATUS holds it
  typedef struct packed {
    logic [2:0]                        reserved_hi;
    logic                              failed;
    logic                              generated;
    logic [CELL_OUT_W-1:0]             cell_check;
    logic [1:0]                        reserved_sig;
    logic [SIG_NUM-1:0][SIG_OUT_W-1:0] sig_check;
    logic [FRAME_W-1:0]                frame;
  } mrs_stt_status_t;

endpackage
