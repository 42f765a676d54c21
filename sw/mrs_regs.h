/* Motueka-RSP registers and ring entries */

#ifndef MRS_REGS_H
#define MRS_REGS_H

#include <stdint.h>

/* Field helpers */
#define MRS_FIELD_GET(reg, name) \
  (((reg) >> name##_SHIFT) & name##_MASK)
#define MRS_FIELD_SET(name, value) \
  (((uint32_t)(value) & name##_MASK) << name##_SHIFT)

/* Signed value of a field of the given width, read unsigned */
#define MRS_SIGN_EXTEND(value, bits) \
  ((int32_t)((uint32_t)(value) ^ (1u << ((bits) - 1u))) - (int32_t)(1u << ((bits) - 1u)))

/* Control and status */
#define MRS_ID_OFFSET                 0x000u
#define MRS_ID_RESET                  0x4D520105u
#define MRS_ID_BLOCK_SHIFT            16u
#define MRS_ID_BLOCK_MASK             0xFFFFu
#define MRS_ID_MAJOR_SHIFT            8u
#define MRS_ID_MAJOR_MASK             0xFFu
#define MRS_ID_MINOR_SHIFT            0u
#define MRS_ID_MINOR_MASK             0xFFu

#define MRS_CTRL_OFFSET               0x004u
#define MRS_CTRL_RESET                0x00000000u
#define MRS_CTRL_COMMIT_SHIFT         0u
#define MRS_CTRL_COMMIT_MASK          0x1u
#define MRS_CTRL_ANGLE_HOLD_SHIFT     1u
#define MRS_CTRL_ANGLE_HOLD_MASK      0x1u

/* Write 1 to request a generated self-test frame. Reads 1 while the request
   is pending, and a write of 0 does not withdraw it. */
#define MRS_CTRL_SELFTEST_SHIFT       2u
#define MRS_CTRL_SELFTEST_MASK        0x1u

#define MRS_STATUS_OFFSET             0x008u
#define MRS_STATUS_RESET              0x00000000u
#define MRS_STATUS_CONFIGURED_SHIFT   0u
#define MRS_STATUS_CONFIGURED_MASK    0x1u
#define MRS_STATUS_ARMED_SHIFT        1u
#define MRS_STATUS_ARMED_MASK         0x1u
#define MRS_STATUS_ACQ_BUSY_SHIFT     2u
#define MRS_STATUS_ACQ_BUSY_MASK      0x1u
#define MRS_STATUS_DOPPLER_BUSY_SHIFT 3u
#define MRS_STATUS_DOPPLER_BUSY_MASK  0x1u
#define MRS_STATUS_DETECT_BUSY_SHIFT  4u
#define MRS_STATUS_DETECT_BUSY_MASK   0x1u
#define MRS_STATUS_ANGLE_BUSY_SHIFT   5u
#define MRS_STATUS_ANGLE_BUSY_MASK    0x1u
#define MRS_STATUS_RING_FULL_SHIFT    6u
#define MRS_STATUS_RING_FULL_MASK     0x1u
#define MRS_STATUS_SET0_IN_USE_SHIFT  7u
#define MRS_STATUS_SET0_IN_USE_MASK   0x1u
#define MRS_STATUS_SET1_IN_USE_SHIFT  8u
#define MRS_STATUS_SET1_IN_USE_MASK   0x1u
#define MRS_STATUS_RC0_OWNER_SHIFT    16u
#define MRS_STATUS_RC0_OWNER_MASK     0x3u
#define MRS_STATUS_RC1_OWNER_SHIFT    18u
#define MRS_STATUS_RC1_OWNER_MASK     0x3u
#define MRS_STATUS_DC0_OWNER_SHIFT    20u
#define MRS_STATUS_DC0_OWNER_MASK     0x3u
#define MRS_STATUS_DC1_OWNER_SHIFT    22u
#define MRS_STATUS_DC1_OWNER_MASK     0x3u

/* Buffer owners in STATUS */
#define MRS_OWNER_FREE                0u
#define MRS_OWNER_INGEST              1u
#define MRS_OWNER_DOPPLER             2u
#define MRS_OWNER_ANGLE               3u

#define MRS_IRQ_STATUS_OFFSET         0x00Cu
#define MRS_IRQ_STATUS_RESET          0x00000000u
#define MRS_IRQ_ENABLE_OFFSET         0x010u
#define MRS_IRQ_ENABLE_RESET          0x00000000u
#define MRS_IRQ_RECORDS_SHIFT         0u
#define MRS_IRQ_RECORDS_MASK          0x1u
#define MRS_IRQ_FRAME_DONE_SHIFT      1u
#define MRS_IRQ_FRAME_DONE_MASK       0x1u
#define MRS_IRQ_ABORT_SHIFT           2u
#define MRS_IRQ_ABORT_MASK            0x1u
#define MRS_IRQ_ERROR_SHIFT           3u
#define MRS_IRQ_ERROR_MASK            0x1u
#define MRS_IRQ_RING_FULL_SHIFT       4u
#define MRS_IRQ_RING_FULL_MASK        0x1u
#define MRS_IRQ_SELFTEST_SHIFT        5u
#define MRS_IRQ_SELFTEST_MASK         0x1u
#define MRS_IRQ_ALL                   0x3Fu

#define MRS_ERR_STATUS_OFFSET         0x014u
#define MRS_ERR_STATUS_RESET          0x00000000u
#define MRS_ERR_LINE_SHIFT            0u
#define MRS_ERR_LINE_MASK             0x1u
#define MRS_ERR_TILE_READ_SHIFT       1u
#define MRS_ERR_TILE_READ_MASK        0x1u
#define MRS_ERR_CUBE_WRITE_SHIFT      2u
#define MRS_ERR_CUBE_WRITE_MASK       0x1u
#define MRS_ERR_RING_WRITE_SHIFT      3u
#define MRS_ERR_RING_WRITE_MASK       0x1u
#define MRS_ERR_SNAP_READ_SHIFT       4u
#define MRS_ERR_SNAP_READ_MASK        0x1u
#define MRS_ERR_OWNER_SHIFT           5u
#define MRS_ERR_OWNER_MASK            0x1u
#define MRS_ERR_RANGE_SAT_SHIFT       6u
#define MRS_ERR_RANGE_SAT_MASK        0x1u
#define MRS_ERR_DOPPLER_SAT_SHIFT     7u
#define MRS_ERR_DOPPLER_SAT_MASK      0x1u
#define MRS_ERR_LIST_OVERFLOW_SHIFT   8u
#define MRS_ERR_LIST_OVERFLOW_MASK    0x1u
#define MRS_ERR_FORMAT_SHIFT          9u
#define MRS_ERR_FORMAT_MASK           0x1u
#define MRS_ERR_ALL                   0x3FFu

#define MRS_FRAME_NEXT_OFFSET         0x018u
#define MRS_FRAME_NEXT_RESET          0x00000000u
#define MRS_FRAME_NEXT_FRAME_SHIFT    0u
#define MRS_FRAME_NEXT_FRAME_MASK     0xFFFFu

#define MRS_COAL_COUNT_OFFSET         0x01Cu
#define MRS_COAL_COUNT_RESET          0x00000000u
#define MRS_COAL_COUNT_COUNT_SHIFT    0u
#define MRS_COAL_COUNT_COUNT_MASK     0xFFFFu

#define MRS_COAL_TIMEOUT_OFFSET       0x020u
#define MRS_COAL_TIMEOUT_RESET        0x00000000u
#define MRS_COAL_TIMEOUT_CYCLES_SHIFT 0u
#define MRS_COAL_TIMEOUT_CYCLES_MASK  0xFFFFFFu

#define MRS_RING_BASE_LO_OFFSET       0x024u
#define MRS_RING_BASE_LO_RESET        0x00000000u
#define MRS_RING_BASE_LO_BASE_SHIFT   5u
#define MRS_RING_BASE_LO_BASE_MASK    0x7FFFFFFu

#define MRS_RING_BASE_HI_OFFSET       0x028u
#define MRS_RING_BASE_HI_RESET        0x00000000u
#define MRS_RING_BASE_HI_BASE_SHIFT   0u
#define MRS_RING_BASE_HI_BASE_MASK    0xFFu

#define MRS_RING_SIZE_OFFSET          0x02Cu
#define MRS_RING_SIZE_RESET           0x00000004u
#define MRS_RING_SIZE_LOG_SHIFT       0u
#define MRS_RING_SIZE_LOG_MASK        0x1Fu
#define MRS_RING_SIZE_LOG_MIN         4u
#define MRS_RING_SIZE_LOG_MAX         16u

#define MRS_RING_HEAD_OFFSET          0x030u
#define MRS_RING_HEAD_RESET           0x00000000u
#define MRS_RING_TAIL_OFFSET          0x034u
#define MRS_RING_TAIL_RESET           0x00000000u

#define MRS_TBL_SEL_OFFSET            0x038u
#define MRS_TBL_SEL_RESET             0x00000000u
#define MRS_TBL_SEL_ID_SHIFT          0u
#define MRS_TBL_SEL_ID_MASK           0xFu
#define MRS_TBL_SEL_SET_SHIFT         8u
#define MRS_TBL_SEL_SET_MASK          0x1u

#define MRS_TBL_INDEX_OFFSET          0x03Cu
#define MRS_TBL_INDEX_RESET           0x00000000u
#define MRS_TBL_INDEX_INDEX_SHIFT     0u
#define MRS_TBL_INDEX_INDEX_MASK      0xFFFFu

#define MRS_TBL_DATA_OFFSET           0x040u

/* Counters, read only, wrap at 2^32 */
#define MRS_CNT_FRAMES_OFFSET         0x080u
#define MRS_CNT_ABORTS_OFFSET         0x084u
#define MRS_CNT_STALL_OFFSET          0x088u
#define MRS_CNT_DISCARD_OFFSET        0x08Cu
#define MRS_CNT_INTERFERENCE_OFFSET   0x090u
#define MRS_CNT_LINES_OFFSET          0x094u
#define MRS_CNT_RANGE_SAT_OFFSET      0x098u
#define MRS_CNT_DOPPLER_SAT_OFFSET    0x09Cu
#define MRS_CNT_RING_ERRORS_OFFSET    0x0A0u
#define MRS_CNT_SNAP_ERRORS_OFFSET    0x0A4u
#define MRS_CNT_FRAMES_DONE_OFFSET    0x0A8u
#define MRS_CNT_RESET                 0x00000000u

#define MRS_CLIP_FLAGS_OFFSET         0x0ACu
#define MRS_CLIP_FLAGS_RESET          0x00000000u
#define MRS_CLIP_FLAGS_RX_SHIFT       0u
#define MRS_CLIP_FLAGS_RX_MASK        0xFFFFu

/* Tile and snapshot reads with a BFP block whose exponent is above 9 */
#define MRS_CNT_FORMAT_ERRORS_OFFSET  0x0B0u

/* Self-test result of the last frame with the tone on, read only, loaded
   with the write response of that frame's summary */
#define MRS_STT_STATUS_OFFSET            0x0C0u
#define MRS_STT_STATUS_RESET             0x00000000u
#define MRS_STT_STATUS_FRAME_SHIFT       0u
#define MRS_STT_STATUS_FRAME_MASK        0xFFFFu
#define MRS_STT_STATUS_SIG_RC_SHIFT      16u
#define MRS_STT_STATUS_SIG_RC_MASK       0x3u
#define MRS_STT_STATUS_SIG_DC_SHIFT      18u
#define MRS_STT_STATUS_SIG_DC_MASK       0x3u
#define MRS_STT_STATUS_SIG_REC_SHIFT     20u
#define MRS_STT_STATUS_SIG_REC_MASK      0x3u
#define MRS_STT_STATUS_CELL_CHECK_SHIFT  24u
#define MRS_STT_STATUS_CELL_CHECK_MASK   0x7u
#define MRS_STT_STATUS_GENERATED_SHIFT   27u
#define MRS_STT_STATUS_GENERATED_MASK    0x1u
#define MRS_STT_STATUS_FAILED_SHIFT      28u
#define MRS_STT_STATUS_FAILED_MASK       0x1u

#define MRS_STT_SIG_RC_OFFSET            0x0C4u
#define MRS_STT_SIG_DC_OFFSET            0x0C8u
#define MRS_STT_SIG_REC_OFFSET           0x0CCu
#define MRS_STT_SIG_RESET                0x00000000u

/* Outcomes of a signature compare, in STT_STATUS and the summary */
#define MRS_SIG_OFF                      0u
#define MRS_SIG_PASSED                   1u
#define MRS_SIG_FAILED                   2u
#define MRS_SIG_NOT_MADE                 3u

/* Outcomes of the tone-cell check, in STT_STATUS and the summary */
#define MRS_CELL_OFF                     0u
#define MRS_CELL_PASSED                  1u
#define MRS_CELL_FAILED                  2u
#define MRS_CELL_ABORTED                 3u
#define MRS_CELL_DROPPED                 4u

/* Pending configuration, refused while STATUS.ARMED is 1 */
#define MRS_N_TX_OFFSET               0x100u
#define MRS_N_TX_RESET                12u
#define MRS_N_TX_VALUE_SHIFT          0u
#define MRS_N_TX_VALUE_MASK           0xFu
#define MRS_N_TX_MIN                  1u
#define MRS_N_TX_MAX                  12u

#define MRS_N_LOOP_OFFSET             0x104u
#define MRS_N_LOOP_RESET              128u
#define MRS_N_LOOP_VALUE_SHIFT        0u
#define MRS_N_LOOP_VALUE_MASK         0xFFu
#define MRS_N_LOOP_MIN                1u
#define MRS_N_LOOP_MAX                128u

#define MRS_N_SAMP_OFFSET             0x108u
#define MRS_N_SAMP_RESET              256u
#define MRS_N_SAMP_VALUE_SHIFT        0u
#define MRS_N_SAMP_VALUE_MASK         0x1FFu
#define MRS_N_SAMP_MIN                2u
#define MRS_N_SAMP_MAX                256u

#define MRS_N_RANGE_OFFSET            0x10Cu
#define MRS_N_RANGE_RESET             256u
#define MRS_N_RANGE_VALUE_SHIFT       0u
#define MRS_N_RANGE_VALUE_MASK        0x1FFu
#define MRS_N_RANGE_MIN               2u
#define MRS_N_RANGE_MAX               256u

#define MRS_RECIP_NS_OFFSET           0x110u
#define MRS_RECIP_NS_RESET            256u
#define MRS_RECIP_NS_VALUE_SHIFT      0u
#define MRS_RECIP_NS_VALUE_MASK       0xFFFFu

#define MRS_RANGE_SHIFT_OFFSET        0x114u
#define MRS_RANGE_SHIFT_RESET         0xFEu
#define MRS_RANGE_SHIFT_STAGES_SHIFT  0u
#define MRS_RANGE_SHIFT_STAGES_MASK   0xFFu

#define MRS_DOPPLER_SHIFT_OFFSET       0x118u
#define MRS_DOPPLER_SHIFT_RESET        0x3Fu
#define MRS_DOPPLER_SHIFT_STAGES_SHIFT 0u
#define MRS_DOPPLER_SHIFT_STAGES_MASK  0x7Fu

#define MRS_TABLE_SET_OFFSET          0x11Cu
#define MRS_TABLE_SET_RESET           0u
#define MRS_TABLE_SET_SET_SHIFT       0u
#define MRS_TABLE_SET_SET_MASK        0x1u

#define MRS_CFAR_CTRL_OFFSET               0x120u
#define MRS_CFAR_CTRL_RESET                0x12084110u
#define MRS_CFAR_CTRL_OS_SHIFT             0u
#define MRS_CFAR_CTRL_OS_MASK              0x1u
#define MRS_CFAR_CTRL_GUARD_RANGE_SHIFT    4u
#define MRS_CFAR_CTRL_GUARD_RANGE_MASK     0x3u
#define MRS_CFAR_CTRL_GUARD_DOPPLER_SHIFT  8u
#define MRS_CFAR_CTRL_GUARD_DOPPLER_MASK   0x3u
#define MRS_CFAR_CTRL_TRAIN_RANGE_SHIFT    12u
#define MRS_CFAR_CTRL_TRAIN_RANGE_MASK     0xFu
#define MRS_CFAR_CTRL_TRAIN_DOPPLER_SHIFT  16u
#define MRS_CFAR_CTRL_TRAIN_DOPPLER_MASK   0xFu
#define MRS_CFAR_CTRL_OS_K_SHIFT           24u
#define MRS_CFAR_CTRL_OS_K_MASK            0x1Fu

#define MRS_CFAR_SCALE_OFFSET         0x124u
#define MRS_CFAR_SCALE_RESET          0x0A00u
#define MRS_CFAR_SCALE_VALUE_SHIFT    0u
#define MRS_CFAR_SCALE_VALUE_MASK     0xFFFFu

#define MRS_DML_TAU1_OFFSET           0x128u
#define MRS_DML_TAU1_RESET            1311u
#define MRS_DML_TAU1_VALUE_SHIFT      0u
#define MRS_DML_TAU1_VALUE_MASK       0xFFFFu

#define MRS_DML_TAU_NOISE_OFFSET      0x12Cu
#define MRS_DML_TAU_NOISE_RESET       342u
#define MRS_DML_TAU_NOISE_VALUE_SHIFT 0u
#define MRS_DML_TAU_NOISE_VALUE_MASK  0xFFFFu

#define MRS_DML_TAU2_OFFSET           0x130u
#define MRS_DML_TAU2_RESET            16384u
#define MRS_DML_TAU2_VALUE_SHIFT      0u
#define MRS_DML_TAU2_VALUE_MASK       0xFFFFu

#define MRS_DML_REQ_CAP_OFFSET        0x134u
#define MRS_DML_REQ_CAP_RESET         2048u
#define MRS_DML_REQ_CAP_VALUE_SHIFT   0u
#define MRS_DML_REQ_CAP_VALUE_MASK    0x1FFFu

#define MRS_INTF_CTRL_OFFSET          0x138u
#define MRS_INTF_CTRL_RESET           0x00000000u
#define MRS_INTF_CTRL_ENABLE_SHIFT    0u
#define MRS_INTF_CTRL_ENABLE_MASK     0x1u
#define MRS_INTF_CTRL_TAPER_SHIFT     8u
#define MRS_INTF_CTRL_TAPER_MASK      0xFu

#define MRS_INTF_THRESHOLD_OFFSET     0x13Cu
#define MRS_INTF_THRESHOLD_RESET      0xFFFFFFFFu

/* Cube bases: LO holds base bits 31:12, HI holds base bits 39:32 */
#define MRS_RC_BASE0_LO_OFFSET        0x140u
#define MRS_RC_BASE0_HI_OFFSET        0x144u
#define MRS_RC_BASE1_LO_OFFSET        0x148u
#define MRS_RC_BASE1_HI_OFFSET        0x14Cu
#define MRS_DC_BASE0_LO_OFFSET        0x150u
#define MRS_DC_BASE0_HI_OFFSET        0x154u
#define MRS_DC_BASE1_LO_OFFSET        0x158u
#define MRS_DC_BASE1_HI_OFFSET        0x15Cu
#define MRS_BASE_RESET                0x00000000u
#define MRS_BASE_LO_BASE_SHIFT        12u
#define MRS_BASE_LO_BASE_MASK         0xFFFFFu
#define MRS_BASE_HI_BASE_SHIFT        0u
#define MRS_BASE_HI_BASE_MASK         0xFFu

/* Cube format of both cubes of a frame */
#define MRS_CUBE_FORMAT_OFFSET        0x160u
#define MRS_CUBE_FORMAT_RESET         0x00000000u
#define MRS_CUBE_FORMAT_BFP_SHIFT     0u
#define MRS_CUBE_FORMAT_BFP_MASK      0x1u

/* MIMO mode of a frame. A DDM commit needs N_TX (the sub-band count M) from
   2 to 12 and N_DDM from 1 to M - 1. N_DDM is not checked in TDM. */
#define MRS_MIMO_MODE_OFFSET          0x164u
#define MRS_MIMO_MODE_RESET           0x00000000u
#define MRS_MIMO_MODE_DDM_SHIFT       0u
#define MRS_MIMO_MODE_DDM_MASK        0x1u

#define MRS_N_DDM_OFFSET              0x168u
#define MRS_N_DDM_RESET               1u
#define MRS_N_DDM_VALUE_SHIFT         0u
#define MRS_N_DDM_VALUE_MASK          0xFu
#define MRS_N_DDM_MIN                 1u
#define MRS_DDM_N_TX_MIN              2u

/* Weak-rotation factor, unsigned with 8 fraction bits */
#define MRS_DDM_WEAK_OFFSET           0x16Cu
#define MRS_DDM_WEAK_RESET            0x0400u
#define MRS_DDM_WEAK_VALUE_SHIFT      0u
#define MRS_DDM_WEAK_VALUE_MASK       0xFFFFu
#define MRS_DDM_WEAK_FRAC_BITS        8u

/* Elevation DML of a frame. A commit with ENABLE 1 needs LEN from 3 to 8, the
   populated elements of the elevation subarray. LEN is not checked with
   ENABLE 0. */
#define MRS_DMLE_CTRL_OFFSET          0x170u
#define MRS_DMLE_CTRL_RESET           0x0800u
#define MRS_DMLE_CTRL_ENABLE_SHIFT    0u
#define MRS_DMLE_CTRL_ENABLE_MASK     0x1u
#define MRS_DMLE_CTRL_LEN_SHIFT       8u
#define MRS_DMLE_CTRL_LEN_MASK        0xFu
#define MRS_DMLE_LEN_MIN              3u
#define MRS_DMLE_LEN_MAX              8u

#define MRS_DMLE_TAU1_OFFSET          0x174u
#define MRS_DMLE_TAU1_RESET           1311u
#define MRS_DMLE_TAU1_VALUE_SHIFT     0u
#define MRS_DMLE_TAU1_VALUE_MASK      0xFFFFu
#define MRS_DMLE_TAU1_FRAC_BITS       16u

#define MRS_DMLE_TAU_NOISE_OFFSET      0x178u
#define MRS_DMLE_TAU_NOISE_RESET       304u
#define MRS_DMLE_TAU_NOISE_VALUE_SHIFT 0u
#define MRS_DMLE_TAU_NOISE_VALUE_MASK  0xFFFFu
#define MRS_DMLE_TAU_NOISE_FRAC_BITS   12u

#define MRS_DMLE_TAU2_OFFSET          0x17Cu
#define MRS_DMLE_TAU2_RESET           16384u
#define MRS_DMLE_TAU2_VALUE_SHIFT     0u
#define MRS_DMLE_TAU2_VALUE_MASK      0xFFFFu
#define MRS_DMLE_TAU2_FRAC_BITS       12u

/* Injected-tone self-test of a frame. A commit is refused with
   CHECK_CELL.ENABLE 1 and CHECK_CELL.RANGE at N_RANGE or above, with
   CHECK_CELL.K at -16, and with TONE_CTRL.NOISE above 16. */
#define MRS_TONE_CTRL_OFFSET             0x184u
#define MRS_TONE_CTRL_RESET              0x00000000u
#define MRS_TONE_CTRL_ADD_SHIFT          0u
#define MRS_TONE_CTRL_ADD_MASK           0x1u
#define MRS_TONE_CTRL_NOISE_SHIFT        8u
#define MRS_TONE_CTRL_NOISE_MASK         0x1Fu
#define MRS_TONE_NOISE_MAX               16u

/* Tone phase steps in turns times 2^24: per sample and per chirp */
#define MRS_TONE_ALPHA_OFFSET            0x188u
#define MRS_TONE_BETA_OFFSET             0x18Cu
#define MRS_TONE_PHASE_RESET             0x00000000u
#define MRS_TONE_PHASE_VALUE_SHIFT       0u
#define MRS_TONE_PHASE_VALUE_MASK        0xFFFFFFu
#define MRS_TONE_PHASE_FRAC_BITS         24u

#define MRS_TONE_SEED_OFFSET             0x190u
#define MRS_TONE_SEED_RESET              0x00000000u

/* Tone cell. K is signed, -15 to 15. */
#define MRS_CHECK_CELL_OFFSET            0x194u
#define MRS_CHECK_CELL_RESET             0x00000000u
#define MRS_CHECK_CELL_RANGE_SHIFT       0u
#define MRS_CHECK_CELL_RANGE_MASK        0xFFu
#define MRS_CHECK_CELL_DOPPLER_SHIFT     8u
#define MRS_CHECK_CELL_DOPPLER_MASK      0x7Fu
#define MRS_CHECK_CELL_K_SHIFT           16u
#define MRS_CHECK_CELL_K_MASK            0x1Fu
#define MRS_CHECK_CELL_K_BITS            5u
#define MRS_CHECK_CELL_ENABLE_SHIFT      31u
#define MRS_CHECK_CELL_ENABLE_MASK       0x1u

/* Expected az_index, its tolerance in steering steps, and the smallest
   beam_snr in log2 units with 4 fraction bits */
#define MRS_CHECK_ANGLE_OFFSET           0x198u
#define MRS_CHECK_ANGLE_RESET            0x00000000u
#define MRS_CHECK_ANGLE_AZ_SHIFT         0u
#define MRS_CHECK_ANGLE_AZ_MASK          0xFFu
#define MRS_CHECK_ANGLE_TOL_SHIFT        8u
#define MRS_CHECK_ANGLE_TOL_MASK         0xFFu
#define MRS_CHECK_ANGLE_SNR_SHIFT        16u
#define MRS_CHECK_ANGLE_SNR_MASK         0x1FFu

/* Signature compares enabled, and their expected CRC-32 values */
#define MRS_SIG_CTRL_OFFSET              0x19Cu
#define MRS_SIG_CTRL_RESET               0x00000000u
#define MRS_SIG_CTRL_RC_SHIFT            0u
#define MRS_SIG_CTRL_RC_MASK             0x1u
#define MRS_SIG_CTRL_DC_SHIFT            1u
#define MRS_SIG_CTRL_DC_MASK             0x1u
#define MRS_SIG_CTRL_REC_SHIFT           2u
#define MRS_SIG_CTRL_REC_MASK            0x1u

#define MRS_SIG_RC_EXPECT_OFFSET         0x1A0u
#define MRS_SIG_DC_EXPECT_OFFSET         0x1A4u
#define MRS_SIG_REC_EXPECT_OFFSET        0x1A8u
#define MRS_SIG_EXPECT_RESET             0x00000000u

/* Velocity disambiguation of a frame. A commit with ENABLE 1 is refused in
   DDM, with K 0, and with VEL_RHO_EVEN or VEL_RHO_ODD outside 0x2000 to
   0x7FFF. None of these is checked with ENABLE 0. */
#define MRS_VEL_CTRL_OFFSET           0x1C0u
#define MRS_VEL_CTRL_RESET            0x0F00u
#define MRS_VEL_CTRL_ENABLE_SHIFT     0u
#define MRS_VEL_CTRL_ENABLE_MASK      0x1u
#define MRS_VEL_CTRL_K_SHIFT          8u
#define MRS_VEL_CTRL_K_MASK           0xFu
#define MRS_VEL_K_MIN                 1u
#define MRS_VEL_K_MAX                 15u

/* Ratio of the chirp-loop periods of frames n - 1 and n, unsigned with 14
   fraction bits, for even and odd frame numbers n */
#define MRS_VEL_RHO_EVEN_OFFSET       0x1C4u
#define MRS_VEL_RHO_ODD_OFFSET        0x1C8u
#define MRS_VEL_RHO_RESET             0x4000u
#define MRS_VEL_RHO_VALUE_SHIFT       0u
#define MRS_VEL_RHO_VALUE_MASK        0xFFFFu
#define MRS_VEL_RHO_FRAC_BITS         14u
#define MRS_VEL_RHO_MIN               0x2000u
#define MRS_VEL_RHO_MAX               0x7FFFu

/* Range migration in range bins per unwrapped Doppler bin, signed with 16
   fraction bits, for even and odd frame numbers */
#define MRS_VEL_MU_EVEN_OFFSET        0x1CCu
#define MRS_VEL_MU_ODD_OFFSET         0x1D0u
#define MRS_VEL_MU_RESET              0x0000u
#define MRS_VEL_MU_VALUE_SHIFT        0u
#define MRS_VEL_MU_VALUE_MASK         0xFFFFu
#define MRS_VEL_MU_BITS               16u
#define MRS_VEL_MU_FRAC_BITS          16u

/* Margins in NCI map-format steps. VEL_GAIN is signed. */
#define MRS_VEL_CAND_OFFSET           0x1D4u
#define MRS_VEL_CAND_RESET            0x1000u
#define MRS_VEL_CAND_VALUE_SHIFT      0u
#define MRS_VEL_CAND_VALUE_MASK       0xFFFFu

#define MRS_VEL_GAIN_OFFSET           0x1D8u
#define MRS_VEL_GAIN_RESET            0x0000u
#define MRS_VEL_GAIN_VALUE_SHIFT      0u
#define MRS_VEL_GAIN_VALUE_MASK       0xFFFFu
#define MRS_VEL_GAIN_BITS             16u

#define MRS_VEL_WEAK_OFFSET           0x1DCu
#define MRS_VEL_WEAK_RESET            0x0100u
#define MRS_VEL_WEAK_VALUE_SHIFT      0u
#define MRS_VEL_WEAK_VALUE_MASK       0xFFFFu

/* Table IDs for TBL_SEL.ID and their word counts */
#define MRS_TBL_RANGE_WINDOW          0u
#define MRS_TBL_DOPPLER_WINDOW        1u
#define MRS_TBL_PHASE_STEP            2u
#define MRS_TBL_CHANNEL_MAP           3u
#define MRS_TBL_CALIBRATION           4u
#define MRS_TBL_DIRECTION             5u
#define MRS_TBL_PAIR                  6u
#define MRS_TBL_EL_DIRECTION          7u
#define MRS_TBL_EL_PAIR               8u
#define MRS_TBL_TONE_WEIGHT           10u

#define MRS_TBL_RANGE_WINDOW_WORDS    256u
#define MRS_TBL_DOPPLER_WINDOW_WORDS  128u
#define MRS_TBL_PHASE_STEP_WORDS      12u
#define MRS_TBL_CHANNEL_MAP_WORDS     72u
#define MRS_TBL_CALIBRATION_WORDS     192u
#define MRS_TBL_DIRECTION_WORDS       8192u
#define MRS_TBL_PAIR_WORDS            65536u
#define MRS_TBL_EL_DIRECTION_WORDS    1024u
#define MRS_TBL_EL_PAIR_WORDS         4096u
#define MRS_TBL_TONE_WEIGHT_WORDS     192u

/* Ring entries: 32 bytes read as eight little-endian 32-bit words */
#define MRS_ENTRY_BYTES               32u
#define MRS_ENTRY_WORDS               8u

#define MRS_ENTRY_FRAME_WORD          0u
#define MRS_ENTRY_FRAME_SHIFT         0u
#define MRS_ENTRY_FRAME_MASK          0xFFFFu
#define MRS_ENTRY_SEQ_WORD            0u
#define MRS_ENTRY_SEQ_SHIFT           16u
#define MRS_ENTRY_SEQ_MASK            0x1FFFu
#define MRS_ENTRY_KIND_WORD           0u
#define MRS_ENTRY_KIND_SHIFT          30u
#define MRS_ENTRY_KIND_MASK           0x3u
#define MRS_ENTRY_KIND_RECORD         1u
#define MRS_ENTRY_KIND_SUMMARY        2u

/* Record (kind 1) */
#define MRS_REC_RANGE_WORD            1u
#define MRS_REC_RANGE_SHIFT           0u
#define MRS_REC_RANGE_MASK            0xFFu
#define MRS_REC_DOPPLER_WORD          1u
#define MRS_REC_DOPPLER_SHIFT         8u
#define MRS_REC_DOPPLER_MASK          0x7Fu
#define MRS_REC_COUNT_WORD            1u
#define MRS_REC_COUNT_SHIFT           16u
#define MRS_REC_COUNT_MASK            0x3u
#define MRS_REC_FLAGS_WORD            1u
#define MRS_REC_FLAGS_SHIFT           24u
#define MRS_REC_FLAGS_MASK            0xFFu
#define MRS_REC_AZ_INDEX_WORD         2u
#define MRS_REC_AZ_INDEX_SHIFT        0u
#define MRS_REC_AZ_INDEX_MASK         0xFFu
#define MRS_REC_AZ_FRAC_WORD          2u
#define MRS_REC_AZ_FRAC_SHIFT         8u
#define MRS_REC_AZ_FRAC_MASK          0xFFu
#define MRS_REC_AZ_INDEX2_WORD        2u
#define MRS_REC_AZ_INDEX2_SHIFT       16u
#define MRS_REC_AZ_INDEX2_MASK        0xFFu
#define MRS_REC_EL_BEAM_WORD          3u
#define MRS_REC_EL_BEAM_SHIFT         0u
#define MRS_REC_EL_BEAM_MASK          0x7u
#define MRS_REC_EL_FRAC_WORD          3u
#define MRS_REC_EL_FRAC_SHIFT         8u
#define MRS_REC_EL_FRAC_MASK          0xFFu
#define MRS_REC_BEAM_SNR_WORD         3u
#define MRS_REC_BEAM_SNR_SHIFT        16u
#define MRS_REC_BEAM_SNR_MASK         0x1FFu
#define MRS_REC_CFAR_SNR_WORD         4u
#define MRS_REC_CFAR_SNR_SHIFT        0u
#define MRS_REC_CFAR_SNR_MASK         0x1FFu
#define MRS_REC_NOISE_WORD            4u
#define MRS_REC_NOISE_SHIFT           16u
#define MRS_REC_NOISE_MASK            0xFFFFu

/* DDM fields of a record, zero in TDM. DOPPLER_FULL and DDM_EXP are signed.
   DOPPLER_FULL also holds the unwrapped index d_s + 128 k of a frame with
   velocity disambiguation on (-1984 to 1983). */
#define MRS_REC_DOPPLER_FULL_WORD     5u
#define MRS_REC_DOPPLER_FULL_SHIFT    0u
#define MRS_REC_DOPPLER_FULL_MASK     0xFFFu
#define MRS_REC_DOPPLER_FULL_BITS     12u
#define MRS_REC_ROTATION_WORD         5u
#define MRS_REC_ROTATION_SHIFT        16u
#define MRS_REC_ROTATION_MASK         0xFu
#define MRS_REC_DDM_EXP_WORD          5u
#define MRS_REC_DDM_EXP_SHIFT         24u
#define MRS_REC_DDM_EXP_MASK          0x1Fu
#define MRS_REC_DDM_EXP_BITS          5u

/* Elevation DML fields of a record, zero when the frame has it off or the
   snapshot read failed. EL_DML_FRAC is signed. */
#define MRS_REC_EL_COUNT_WORD         6u
#define MRS_REC_EL_COUNT_SHIFT        0u
#define MRS_REC_EL_COUNT_MASK         0x3u
#define MRS_REC_EL_EDGE_WORD          6u
#define MRS_REC_EL_EDGE_SHIFT         2u
#define MRS_REC_EL_EDGE_MASK          0x1u
#define MRS_REC_EL_INDEX_WORD         6u
#define MRS_REC_EL_INDEX_SHIFT        8u
#define MRS_REC_EL_INDEX_MASK         0x3Fu
#define MRS_REC_EL_DML_FRAC_WORD      6u
#define MRS_REC_EL_DML_FRAC_SHIFT     16u
#define MRS_REC_EL_DML_FRAC_MASK      0xFFu
#define MRS_REC_EL_DML_FRAC_BITS      8u
#define MRS_REC_EL_INDEX2_WORD        6u
#define MRS_REC_EL_INDEX2_SHIFT       24u
#define MRS_REC_EL_INDEX2_MASK        0x3Fu

/* Velocity disambiguation flags of a record, zero when the frame has it off.
   A record whose snapshot read failed keeps them. */
#define MRS_REC_VEL_RESOLVED_WORD     6u
#define MRS_REC_VEL_RESOLVED_SHIFT    30u
#define MRS_REC_VEL_RESOLVED_MASK     0x1u
#define MRS_REC_VEL_WEAK_WORD         6u
#define MRS_REC_VEL_WEAK_SHIFT        31u
#define MRS_REC_VEL_WEAK_MASK         0x1u

/* Set in every record of a generated self-test frame */
#define MRS_REC_GENERATED_WORD        7u
#define MRS_REC_GENERATED_SHIFT       0u
#define MRS_REC_GENERATED_MASK        0x1u

/* Record flags */
#define MRS_REC_FLAG_EDGE             (1u << 0)
#define MRS_REC_FLAG_READ_ERROR       (1u << 1)
#define MRS_REC_FLAG_REQUESTED        (1u << 2)
#define MRS_REC_FLAG_CAPPED           (1u << 3)
#define MRS_REC_FLAG_FFT_SAT          (1u << 4)
#define MRS_REC_FLAG_TILE_ERROR       (1u << 5)
#define MRS_REC_FLAG_FORMAT_ERROR     (1u << 6)
#define MRS_REC_FLAG_WEAK_ROTATION    (1u << 7)

/* Frame summary (kind 2) */
#define MRS_SUM_RECORDS_WORD          1u
#define MRS_SUM_RECORDS_SHIFT         0u
#define MRS_SUM_RECORDS_MASK          0x1FFFu
#define MRS_SUM_TOTAL_WORD            1u
#define MRS_SUM_TOTAL_SHIFT           16u
#define MRS_SUM_TOTAL_MASK            0xFFFFu
#define MRS_SUM_DROPS_WORD            2u
#define MRS_SUM_DROPS_SHIFT           0u
#define MRS_SUM_DROPS_MASK            0xFFFFu
#define MRS_SUM_FAILED_WRITES_WORD    2u
#define MRS_SUM_FAILED_WRITES_SHIFT   16u
#define MRS_SUM_FAILED_WRITES_MASK    0xFFFFu
#define MRS_SUM_REQUESTS_WORD         3u
#define MRS_SUM_REQUESTS_SHIFT        0u
#define MRS_SUM_REQUESTS_MASK         0x1FFFu
#define MRS_SUM_FLAGS_WORD            3u
#define MRS_SUM_FLAGS_SHIFT           16u
#define MRS_SUM_FLAGS_MASK            0xFFFFu
#define MRS_SUM_RANGE_SAT_WORD        4u
#define MRS_SUM_RANGE_SAT_SHIFT       0u
#define MRS_SUM_RANGE_SAT_MASK        0xFFFFu
#define MRS_SUM_DOPPLER_SAT_WORD      4u
#define MRS_SUM_DOPPLER_SAT_SHIFT     16u
#define MRS_SUM_DOPPLER_SAT_MASK      0xFFFFu
#define MRS_SUM_READ_ERRORS_WORD      5u
#define MRS_SUM_READ_ERRORS_SHIFT     0u
#define MRS_SUM_READ_ERRORS_MASK      0xFFFFu
#define MRS_SUM_EL_PAIRS_WORD         5u
#define MRS_SUM_EL_PAIRS_SHIFT        16u
#define MRS_SUM_EL_PAIRS_MASK         0x1FFFu
#define MRS_SUM_VEL_RESOLVED_WORD     6u
#define MRS_SUM_VEL_RESOLVED_SHIFT    0u
#define MRS_SUM_VEL_RESOLVED_MASK     0x1FFFu

/* Self-test outcomes of a frame with the tone on, zero in other frames */
#define MRS_SUM_SIG_RC_WORD           6u
#define MRS_SUM_SIG_RC_SHIFT          16u
#define MRS_SUM_SIG_RC_MASK           0x3u
#define MRS_SUM_SIG_DC_WORD           6u
#define MRS_SUM_SIG_DC_SHIFT          18u
#define MRS_SUM_SIG_DC_MASK           0x3u
#define MRS_SUM_SIG_REC_WORD          6u
#define MRS_SUM_SIG_REC_SHIFT         20u
#define MRS_SUM_SIG_REC_MASK          0x3u
#define MRS_SUM_CELL_CHECK_WORD       6u
#define MRS_SUM_CELL_CHECK_SHIFT      24u
#define MRS_SUM_CELL_CHECK_MASK       0x7u

/* Summary flags */
#define MRS_SUM_FLAG_ABORTED          (1u << 0)
#define MRS_SUM_FLAG_TILE_READ        (1u << 1)
#define MRS_SUM_FLAG_CUBE_WRITE       (1u << 2)
#define MRS_SUM_FLAG_RANGE_SAT        (1u << 3)
#define MRS_SUM_FLAG_DOPPLER_SAT      (1u << 4)
#define MRS_SUM_FLAG_LIST_OVERFLOW    (1u << 5)
#define MRS_SUM_FLAG_CAPPED           (1u << 6)
#define MRS_SUM_FLAG_SNAP_READ        (1u << 7)
#define MRS_SUM_FLAG_FORMAT_ERROR     (1u << 8)
#define MRS_SUM_FLAG_DDM              (1u << 9)
#define MRS_SUM_FLAG_DMLE             (1u << 10)
#define MRS_SUM_FLAG_VEL              (1u << 11)
#define MRS_SUM_FLAG_VEL_NO_MAP       (1u << 12)
#define MRS_SUM_FLAG_TONE             (1u << 13)
#define MRS_SUM_FLAG_GENERATED        (1u << 14)
#define MRS_SUM_FLAG_SELFTEST_FAILED  (1u << 15)

/* Entry field of a ring entry held as eight words */
#define MRS_ENTRY_GET(words, name) \
  (((words)[name##_WORD] >> name##_SHIFT) & name##_MASK)

#endif /* MRS_REGS_H */
