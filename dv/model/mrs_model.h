/* Motueka-RSP reference model */

#ifndef MRS_MODEL_H
#define MRS_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Geometry */
#define MRS_N_RX 16
#define MRS_N_TX_MAX 12
#define MRS_N_CH 192
#define MRS_N_LOOP_MAX 128
#define MRS_N_SAMP_MAX 256
#define MRS_N_RANGE_MAX 256
#define MRS_N_DOPPLER 128
#define MRS_N_AZ 64
#define MRS_N_EL 8
#define MRS_N_ELEM 72
#define MRS_N_STEER 256
#define MRS_N_EL_STEER 64
#define MRS_DET_MAX 4096
#define MRS_MAP_CELLS (MRS_N_RANGE_MAX * MRS_N_DOPPLER)

/* Memory layout */
#define MRS_CUBE_BYTES 25165824u
#define MRS_BFP_BLOCK_WORDS 8
#define MRS_ENTRY_WORDS 8

/* Control and status registers */
#define MRS_REG_ID 0x000
#define MRS_REG_CTRL 0x004
#define MRS_REG_STATUS 0x008
#define MRS_REG_IRQ_STATUS 0x00C
#define MRS_REG_IRQ_ENABLE 0x010
#define MRS_REG_ERR_STATUS 0x014
#define MRS_REG_FRAME_NEXT 0x018
#define MRS_REG_COAL_COUNT 0x01C
#define MRS_REG_COAL_TIMEOUT 0x020
#define MRS_REG_RING_BASE_LO 0x024
#define MRS_REG_RING_BASE_HI 0x028
#define MRS_REG_RING_SIZE 0x02C
#define MRS_REG_RING_HEAD 0x030
#define MRS_REG_RING_TAIL 0x034
#define MRS_REG_TBL_SEL 0x038
#define MRS_REG_TBL_INDEX 0x03C
#define MRS_REG_TBL_DATA 0x040

/* Counters */
#define MRS_REG_CNT_FRAMES 0x080
#define MRS_REG_CNT_ABORTS 0x084
#define MRS_REG_CNT_STALL 0x088
#define MRS_REG_CNT_DISCARD 0x08C
#define MRS_REG_CNT_INTERFERENCE 0x090
#define MRS_REG_CNT_LINES 0x094
#define MRS_REG_CNT_RANGE_SAT 0x098
#define MRS_REG_CNT_DOPPLER_SAT 0x09C
#define MRS_REG_CNT_RING_ERRORS 0x0A0
#define MRS_REG_CNT_SNAP_ERRORS 0x0A4
#define MRS_REG_CNT_FRAMES_DONE 0x0A8
#define MRS_REG_CLIP_FLAGS 0x0AC
#define MRS_REG_CNT_FORMAT_ERRORS 0x0B0

/* Self-test results of the last frame with the tone on */
#define MRS_REG_STT_STATUS 0x0C0
#define MRS_REG_STT_SIG_RC 0x0C4
#define MRS_REG_STT_SIG_DC 0x0C8
#define MRS_REG_STT_SIG_REC 0x0CC

/* Pending configuration; word i of a configuration image is register 0x100 + 4 i */
#define MRS_REG_CFG_BASE 0x100
#define MRS_CFG_WORDS 32
#define MRS_CFG_N_TX 0
#define MRS_CFG_N_LOOP 1
#define MRS_CFG_N_SAMP 2
#define MRS_CFG_N_RANGE 3
#define MRS_CFG_RECIP_NS 4
#define MRS_CFG_RANGE_SHIFT 5
#define MRS_CFG_DOPPLER_SHIFT 6
#define MRS_CFG_TABLE_SET 7
#define MRS_CFG_CFAR_CTRL 8
#define MRS_CFG_CFAR_SCALE 9
#define MRS_CFG_DML_TAU1 10
#define MRS_CFG_DML_TAU_NOISE 11
#define MRS_CFG_DML_TAU2 12
#define MRS_CFG_DML_REQ_CAP 13
#define MRS_CFG_INTF_CTRL 14
#define MRS_CFG_INTF_THRESHOLD 15
#define MRS_CFG_RC_BASE0_LO 16
#define MRS_CFG_RC_BASE0_HI 17
#define MRS_CFG_RC_BASE1_LO 18
#define MRS_CFG_RC_BASE1_HI 19
#define MRS_CFG_DC_BASE0_LO 20
#define MRS_CFG_DC_BASE0_HI 21
#define MRS_CFG_DC_BASE1_LO 22
#define MRS_CFG_DC_BASE1_HI 23
#define MRS_CFG_CUBE_FORMAT 24
#define MRS_CFG_MIMO_MODE 25
#define MRS_CFG_N_DDM 26
#define MRS_CFG_DDM_WEAK 27
#define MRS_CFG_DMLE_CTRL 28
#define MRS_CFG_DMLE_TAU1 29
#define MRS_CFG_DMLE_TAU_NOISE 30
#define MRS_CFG_DMLE_TAU2 31

/* Elevation DML registers, in the pending set */
#define MRS_REG_DMLE_CTRL 0x170
#define MRS_REG_DMLE_TAU1 0x174
#define MRS_REG_DMLE_TAU_NOISE 0x178
#define MRS_REG_DMLE_TAU2 0x17C

/* Velocity disambiguation registers, in the pending set with their own image of
   MRS_VEL_WORDS words; word i is register 0x1C0 + 4 i */
#define MRS_REG_VEL_BASE 0x1C0
#define MRS_VEL_WORDS 8
#define MRS_VEL_CTRL 0
#define MRS_VEL_RHO_EVEN 1
#define MRS_VEL_RHO_ODD 2
#define MRS_VEL_MU_EVEN 3
#define MRS_VEL_MU_ODD 4
#define MRS_VEL_CAND 5
#define MRS_VEL_GAIN 6
#define MRS_VEL_WEAK 7
#define MRS_REG_VEL_CTRL 0x1C0
#define MRS_REG_VEL_RHO_EVEN 0x1C4
#define MRS_REG_VEL_RHO_ODD 0x1C8
#define MRS_REG_VEL_MU_EVEN 0x1CC
#define MRS_REG_VEL_MU_ODD 0x1D0
#define MRS_REG_VEL_CAND 0x1D4
#define MRS_REG_VEL_GAIN 0x1D8
#define MRS_REG_VEL_WEAK 0x1DC

/* Injected-tone self-test registers, in the pending set with their own image of
   MRS_TONE_WORDS words; word i is register 0x184 + 4 i */
#define MRS_REG_TONE_BASE 0x184
#define MRS_TONE_WORDS 10
#define MRS_TONE_CTRL 0
#define MRS_TONE_ALPHA 1
#define MRS_TONE_BETA 2
#define MRS_TONE_SEED 3
#define MRS_TONE_CHECK_CELL 4
#define MRS_TONE_CHECK_ANGLE 5
#define MRS_TONE_SIG_CTRL 6
#define MRS_TONE_SIG_RC_EXPECT 7
#define MRS_TONE_SIG_DC_EXPECT 8
#define MRS_TONE_SIG_REC_EXPECT 9
#define MRS_REG_TONE_CTRL 0x184
#define MRS_REG_TONE_ALPHA 0x188
#define MRS_REG_TONE_BETA 0x18C
#define MRS_REG_TONE_SEED 0x190
#define MRS_REG_CHECK_CELL 0x194
#define MRS_REG_CHECK_ANGLE 0x198
#define MRS_REG_SIG_CTRL 0x19C
#define MRS_REG_SIG_RC_EXPECT 0x1A0
#define MRS_REG_SIG_DC_EXPECT 0x1A4
#define MRS_REG_SIG_REC_EXPECT 0x1A8

/* Register fields, as bit positions */
#define MRS_CTRL_COMMIT 0
#define MRS_CTRL_ANGLE_HOLD 1
#define MRS_CTRL_SELFTEST 2
#define MRS_TONE_CTRL_ADD 0
#define MRS_TONE_CTRL_NOISE 8
#define MRS_CHECK_CELL_RANGE 0
#define MRS_CHECK_CELL_DOPPLER 8
#define MRS_CHECK_CELL_K 16
#define MRS_CHECK_CELL_ENABLE 31
#define MRS_CHECK_ANGLE_AZ 0
#define MRS_CHECK_ANGLE_TOL 8
#define MRS_CHECK_ANGLE_SNR 16

/* Signatures: bit n of SIG_CTRL, and the order of every array of three */
#define MRS_SIG_RC 0
#define MRS_SIG_DC 1
#define MRS_SIG_REC 2

/* Check outcomes of the summary and STT_STATUS */
#define MRS_SIG_OFF 0
#define MRS_SIG_PASSED 1
#define MRS_SIG_FAILED 2
#define MRS_SIG_ABORTED 3
#define MRS_CELL_OFF 0
#define MRS_CELL_PASSED 1
#define MRS_CELL_FAILED 2
#define MRS_CELL_ABORTED 3
#define MRS_CELL_DROPPED 4

/* STT_STATUS: frame 15:0, outcome of signature n at 17 + 2 n : 16 + 2 n, cell check
   26:24, generated 27, failed 28 */
#define MRS_STT_SIG 16
#define MRS_STT_CELL 24
#define MRS_STT_GENERATED 27
#define MRS_STT_FAILED 28

/* Entry bits: summary flags 13 to 15 and outcomes, record generated flag */
#define MRS_SUM_FLAG_TONE 125
#define MRS_SUM_FLAG_GENERATED 126
#define MRS_SUM_FLAG_FAILED 127
#define MRS_SUM_SIG 208
#define MRS_SUM_CELL 216
#define MRS_REC_GENERATED 224

/* Tables */
#define MRS_TBL_RANGE_WINDOW 0
#define MRS_TBL_DOPPLER_WINDOW 1
#define MRS_TBL_PHASE_STEP 2
#define MRS_TBL_CHANNEL_MAP 3
#define MRS_TBL_CALIBRATION 4
#define MRS_TBL_DIRECTION 5
#define MRS_TBL_PAIR 6
#define MRS_TBL_EL_DIRECTION 7
#define MRS_TBL_EL_PAIR 8
#define MRS_TBL_COUNT 9
#define MRS_TBL_TONE_WEIGHT 10

/* Interrupt and error status bits */
#define MRS_IRQ_RECORDS 0
#define MRS_IRQ_FRAME_DONE 1
#define MRS_IRQ_ABORT 2
#define MRS_IRQ_ERROR 3
#define MRS_IRQ_RING_FULL 4
#define MRS_IRQ_SELFTEST 5

#define MRS_ERR_LINE 0
#define MRS_ERR_TILE_READ 1
#define MRS_ERR_CUBE_WRITE 2
#define MRS_ERR_RING_WRITE 3
#define MRS_ERR_SNAP_READ 4
#define MRS_ERR_OWNER 5
#define MRS_ERR_RANGE_SAT 6
#define MRS_ERR_DOPPLER_SAT 7
#define MRS_ERR_LIST_OVERFLOW 8
#define MRS_ERR_FORMAT 9

/*
 * Packed words. Each follows the bit layout of the package struct of the same
 * name, so a DPI-C caller can pass the SystemVerilog value as it is.
 *   mrs_det_t       range 39:32, doppler 31:25, snr 24:16, noise 15:0
 *   mrs_bf_res_t    az_beam 25:20, el_beam 19:17, el_frac 16:9, beam_snr 8:0
 *   mrs_dml1_res_t  index 18:11, frac 10:3, edge_hit 2, requested 1, capped 0
 *   mrs_dml2_res_t  two 16, index_a 15:8, index_b 7:0
 *   mrs_dmle_res_t  count 22:21, index 20:15, frac 14:7, index2 6:1, edge_hit 0
 *   mrs_vel_res_t   resolved 6, weak 5, k 4:0 (signed)
 * A complex sample word holds I in bits 15:0 and Q in bits 31:16.
 */

/* Pack and unpack helpers */
uint64_t mrs_det_pack(uint32_t range, uint32_t doppler, uint32_t snr, uint32_t noise);
uint64_t mrs_bf_pack(uint32_t az_beam, uint32_t el_beam, int32_t el_frac, uint32_t beam_snr);
uint64_t mrs_dml1_pack(uint32_t index, int32_t frac, uint32_t edge_hit, uint32_t requested,
                       uint32_t capped);
uint64_t mrs_dml2_pack(uint32_t two, uint32_t index_a, uint32_t index_b);
uint64_t mrs_dmle_pack(uint32_t count, uint32_t index, int32_t frac, uint32_t index2,
                       uint32_t edge_hit);

/* Words of table id (0 for an ID that takes no writes) */
uint32_t mrs_table_words(uint32_t id);

/* NCI map format */
uint32_t mrs_nci_encode(uint64_t power);
uint64_t mrs_nci_decode(uint32_t entry);

/*
 * Per-unit functions. cfg is a configuration image (MRS_CFG_WORDS words) and
 * table arguments hold the table words exactly as written to TBL_DATA. Each
 * function returns what its unit passes on; counts of saturation and clip
 * events come back through the info arguments where the unit has them.
 */

/* Condition one line of n_samp samples into 17-bit values, out[2n] = I and out[2n + 1] = Q;
   info[0] clip flag, info[1] samples zeroed */
void mrs_ingest_line(const uint32_t *cfg, const uint32_t *samples, int32_t *out,
                     uint32_t *info);

/* Window and transform one conditioned line, line[2n] = I and line[2n + 1] = Q; out holds
   256 bins as packed 16-bit samples, returns saturation events */
uint32_t mrs_range_fft(const uint32_t *cfg, const uint32_t *window, const int32_t *line,
                       uint32_t *out);

/* Doppler transform of one channel of one range bin: in holds n_loop samples in loop
   order, out the 128 bins in FFT order after phase correction; returns saturation events */
uint32_t mrs_doppler_fft(const uint32_t *cfg, const uint32_t *window, uint32_t phase_step,
                         const uint32_t *in, uint32_t *out);

/* NCI entry of one cell from the Doppler-cube samples of its count active channels */
uint32_t mrs_nci_cell(const uint32_t *samples, uint32_t count);

/* CFAR over an NCI map (entry r * 128 + d); fills list, returns its length */
uint32_t mrs_cfar(const uint32_t *cfg, const uint16_t *map, uint64_t *list, uint32_t *total,
                  uint32_t *drops);

/* Calibrate a 192-channel snapshot into 72 elements (0 to 63 azimuth row, 64 to 71
   elevation subarray) */
void mrs_snap_calibrate(const uint32_t *channel_map, const uint32_t *calibration,
                        const uint32_t *snapshot, int32_t *elem_i, int32_t *elem_q);

/* DDM demultiplexer of one snapshot. m sub-bands (N_TX), n_ddm transmitters (N_DDM),
   weak_factor as DDM_WEAK, doppler the folded bin d (0 to 127). snapshot holds 192
   channel words (I in bits 15:0, Q in bits 31:16, signed); channels 16 p + r with p < m
   are used. out receives the 192 demultiplexed channel words in the same word format
   (channels from 16 n_ddm up are zero). info[0] rotation q0, info[1] exponent e (signed),
   info[2] weak flag, info[3] full Doppler index (signed). */
void mrs_ddm_demux(uint32_t m, uint32_t n_ddm, uint32_t weak_factor, uint32_t doppler,
                   const uint32_t *snapshot, uint32_t *out, int32_t *info);

/* An m outside 2 to 12 gives the result of a failed snapshot read (zero channels,
   info 0, 0, 0 and the signed folded bin) */

/* Coarse beamformer; returns mrs_bf_res_t */
uint64_t mrs_bf(const uint32_t *cfg, const int32_t *elem_i, const int32_t *elem_q,
                uint32_t noise);

/* Coarse beamformer of a row with the DDM exponent e_d of its detection (0 in TDM,
   where it equals mrs_bf) */
uint64_t mrs_bf_ddm(const uint32_t *cfg, const int32_t *elem_i, const int32_t *elem_q,
                    uint32_t noise, int32_t ddm_exp);

/*
 * Single-target DML over the azimuth row (elements 0 to 63). requests is the
 * number of two-target requests the frame has made before this detection. products receives r_s for
 * s = 0 to 255 as I, Q pairs (512 values), and scalars the values that DML2 takes
 * with them: [0] block exponent, [1] E', [2] P1, [3] argmax index. Returns
 * mrs_dml1_res_t.
 */
uint64_t mrs_dml1(const uint32_t *cfg, const uint32_t *direction, const int32_t *row_i,
                  const int32_t *row_q, uint32_t noise, uint32_t read_error, uint32_t requests,
                  int64_t *products, int64_t *scalars);

/* DML1 with the DDM exponent e_d of the detection in the noise term of the residual
   test (0 in TDM, where it equals mrs_dml1) */
uint64_t mrs_dml1_ddm(const uint32_t *cfg, const uint32_t *direction, const int32_t *row_i,
                      const int32_t *row_q, uint32_t noise, uint32_t read_error,
                      uint32_t requests, int64_t *products, int64_t *scalars, int32_t ddm_exp);

/* Two-target DML over the products of one request; returns mrs_dml2_res_t */
uint64_t mrs_dml2(const uint32_t *cfg, const uint32_t *pair, const int64_t *products,
                  const int64_t *scalars);

/*
 * Elevation DML over the subarray (elements 64 to 63 + L of elem_i and elem_q, L from
 * DMLE_CTRL.LEN). direction and pair hold tables 7 and 8, noise and ddm_exp are those of
 * the detection. Returns mrs_dmle_res_t, zero for a skipped detection (DMLE_CTRL.ENABLE
 * 0 or read_error). products and scalars may be NULL. products receives r_s for s = 0 to
 * 63 as I, Q pairs (128 values). scalars receives [0] block exponent, [1] E', [2] P1,
 * [3] argmax s*, [4] R1, [5] T_n (clamped to 2^63 - 1), [6] C2, [7] lower and [8] higher
 * index of the winning pair, [9] single fit rejected, [10] two-target decision. Both are
 * filled from the elements for a skipped detection as well.
 */
uint64_t mrs_dmle(const uint32_t *cfg, const uint32_t *direction, const uint32_t *pair,
                  const int32_t *elem_i, const int32_t *elem_q, uint32_t noise, int32_t ddm_exp,
                  uint32_t read_error, int64_t *products, int64_t *scalars);

/* Ring record of one detection; frame_flags holds record flag bits 4 and 5, and
   format_error (record flag 6) goes with read_error for a BFP snapshot format error */
void mrs_pcw_record(uint32_t frame, uint32_t seq, uint64_t det, uint64_t bf, uint64_t dml1,
                    uint64_t dml2, uint32_t frame_flags, uint32_t read_error, uint32_t *words,
                    uint32_t format_error);

/* Frame summary; flags as the summary's flag field (bits 7:0), format_error its flag 8 */
void mrs_pcw_summary(uint32_t frame, uint32_t records, uint32_t total, uint32_t drops,
                     uint32_t failed_writes, uint32_t requests, uint32_t flags,
                     uint32_t range_sat, uint32_t doppler_sat, uint32_t read_errors,
                     uint32_t *words, uint32_t format_error);

/* Record and summary of a DDM frame. ddm holds the demultiplexer result as info of
   mrs_ddm_demux (rotation, exponent, weak flag, full Doppler index), packed as given
   into bits 171:160, 179:176, 188:184 and record flag 7, so pass the result of a failed
   read (0, 0, 0, d_s) for a read or format error. The summary sets flag 9 when ddm is 1.
   The other fields are those of mrs_pcw_record and mrs_pcw_summary. */
void mrs_pcw_record_ddm(uint32_t frame, uint32_t seq, uint64_t det, uint64_t bf, uint64_t dml1,
                        uint64_t dml2, uint32_t frame_flags, uint32_t read_error, uint32_t *words,
                        uint32_t format_error, const int32_t *ddm);
void mrs_pcw_summary_ddm(uint32_t frame, uint32_t records, uint32_t total, uint32_t drops,
                         uint32_t failed_writes, uint32_t requests, uint32_t flags,
                         uint32_t range_sat, uint32_t doppler_sat, uint32_t read_errors,
                         uint32_t *words, uint32_t format_error, uint32_t ddm);

/* Record and summary with every field. ddm may be NULL for a TDM frame. dmle is the
   mrs_dmle_res_t of the detection (0 when the frame has elevation DML off), packed into
   bits 221:192 and zeroed for a read or format error. The summary sets flag 10 when
   dmle_on is 1 and carries el_pairs in bits 188:176. */
void mrs_pcw_record_full(uint32_t frame, uint32_t seq, uint64_t det, uint64_t bf,
                         uint64_t dml1, uint64_t dml2, uint32_t frame_flags,
                         uint32_t read_error, uint32_t *words, uint32_t format_error,
                         const int32_t *ddm, uint64_t dmle);
void mrs_pcw_summary_full(uint32_t frame, uint32_t records, uint32_t total, uint32_t drops,
                          uint32_t failed_writes, uint32_t requests, uint32_t flags,
                          uint32_t range_sat, uint32_t doppler_sat, uint32_t read_errors,
                          uint32_t *words, uint32_t format_error, uint32_t ddm,
                          uint32_t dmle_on, uint32_t el_pairs);

/* Record and summary of a frame with velocity disambiguation on. vel is the
   mrs_vel_res_t of the detection: doppler_full becomes d_s + 128 k and bits 222 and 223
   carry the flags, kept for a read or format error. The summary sets flag 11, flag 12
   when vel_no_map is 1, and carries vel_resolved in bits 204:192. With vel_on 0 both
   equal mrs_pcw_record_full and mrs_pcw_summary_full. */
void mrs_pcw_record_vel(uint32_t frame, uint32_t seq, uint64_t det, uint64_t bf,
                        uint64_t dml1, uint64_t dml2, uint32_t frame_flags,
                        uint32_t read_error, uint32_t *words, uint32_t format_error,
                        const int32_t *ddm, uint64_t dmle, uint32_t vel_on, uint32_t vel);
void mrs_pcw_summary_vel(uint32_t frame, uint32_t records, uint32_t total, uint32_t drops,
                         uint32_t failed_writes, uint32_t requests, uint32_t flags,
                         uint32_t range_sat, uint32_t doppler_sat, uint32_t read_errors,
                         uint32_t *words, uint32_t format_error, uint32_t ddm,
                         uint32_t dmle_on, uint32_t el_pairs, uint32_t vel_on,
                         uint32_t vel_no_map, uint32_t vel_resolved);

/*
 * Velocity disambiguation. rho, mu, cand, gain and weak are the raw 16-bit register
 * fields, with mu and gain read as signed; range, doppler (FFT order), noise and entry
 * are those of the list entry, and kept_rows the N_r of the kept map's tag.
 */

// map and kept are 256 x 128 entries, index r * 128 + d
void mrs_vel_dilate(const uint16_t *map, int n_range, uint16_t *kept);
// returns bit 6 resolved, bit 5 weak, bits 4:0 k in two's complement; usable = 0 gives 0
uint32_t mrs_vel_test(const uint16_t *kept, int kept_rows, int usable, int k_max,
                      uint32_t rho, uint32_t mu, uint32_t cand, uint32_t gain, uint32_t weak,
                      int range, int doppler, uint32_t noise, uint32_t entry);
// one element rotated by the resolved k of slot phase step phi (24 bits)
void mrs_vel_rotate(int k, uint32_t phi, int16_t xi, int16_t xq, int16_t *yi, int16_t *yq);

/* Self-test fields of a record (bit 224) and of a summary (flags 13 to 15, outcomes at
   213:208 and 218:216); flag 15 is set when an outcome is a failure. sig holds the three
   signature outcomes in the order MRS_SIG_RC, MRS_SIG_DC, MRS_SIG_REC. */
void mrs_pcw_record_generated(uint32_t *words, uint32_t generated);
void mrs_pcw_summary_selftest(uint32_t *words, uint32_t tone, uint32_t generated,
                              const uint32_t *sig, uint32_t cell_check);

/* Whether a record passes the tone-cell check of CHECK_CELL and CHECK_ANGLE */
int mrs_tone_cell_match(const uint32_t *record, uint32_t check_cell, uint32_t check_angle);

/*
 * Injected-tone self-test. mrs_tone_samples gives the tone of weight (vi, vq) without
 * noise for samples first_sample to first_sample + count - 1 of a line of chirp index
 * chirp (l N_tx + t), with alpha and beta as in TONE_ALPHA and TONE_BETA.
 * mrs_tone_noise gives the noise of as many beats after a reload with seed, four
 * components a beat (I and Q of the first sample, then of the second), for bits of 0
 * to 16.
 */
void mrs_tone_samples(uint32_t alpha, uint32_t beta, uint32_t chirp, int16_t vi, int16_t vq,
                      uint32_t first_sample, uint32_t count, int16_t *ti, int16_t *tq);
void mrs_tone_noise(uint32_t seed, uint32_t bits, uint32_t beats, int16_t *noise);

/* CRC-32 of zlib: crc is the value of the bytes before, 0 to start */
uint32_t mrs_crc32(uint32_t crc, const uint8_t *data, uint64_t bytes);

/*
 * BFP block of 16 receivers in MRS_BFP_BLOCK_WORDS words, with bit n of the 32-byte
 * beat in bit n % 32 of word n / 32. The decoder returns 1 for a format error
 * (exponent above 9) and gives zero samples, otherwise it returns 0.
 */
void mrs_bfp_encode(const int16_t *i, const int16_t *q, uint32_t *block);
int mrs_bfp_decode(const uint32_t *block, int16_t *i, int16_t *q);

/*
 * Block model. Calls follow the order of events at the ports: an APB access when
 * it completes, a stream beat when it is accepted, and mrs_model_frame_done when
 * the write response of a summary returns. An access that completes in the cycle
 * of a frame admission is judged on the state before the admission, so pass it
 * ahead of the beat. The exception is a commit that finds the set not armed,
 * which goes after the beat because it arms the set for the following admission.
 *
 * A frame start is admitted only when the slot of its frame n is free, which is
 * when frame n - 2 is done. Until then the model holds the frame start and the
 * beats accepted behind it, and a commit in that time arms the set for frame n.
 *
 * A CTRL.SELFTEST request is served as soon as it is pending, a configuration has
 * been committed and no frame is in progress, that is at the write itself, after
 * the last line or the abort of the stream frame in progress, or at the commit
 * after the write. The generated frame then waits for its slot like a frame start
 * and is admitted ahead of any frame start the model holds, with the armed set,
 * the next number and the next slot. The model makes all its lines at once, so
 * the beats accepted afterwards come after the generated frame. A frame start
 * that arrives while a request waits for its slot is held behind it and asks for
 * the slot after. The block serves the request a cycle after the write, so a
 * frame start accepted within a few cycles of the write may be ordered the other
 * way there, so a test keeps the two apart. A reset clears the request.
 *
 * The stream frame count of velocity disambiguation counts the admitted stream
 * frames since the reset. The signatures of a frame cover the range-cube units in
 * chirp order (block by block within a chirp), the Doppler-cube units pass by pass
 * (range block, then slot group) and within a pass range bin 2b then 2b + 1, each
 * Doppler bin by Doppler bin, and the records in ring order.
 */
typedef struct mrs_model mrs_model;

mrs_model *mrs_model_new(void);
void mrs_model_free(mrs_model *model);

/* rst_n or axi_rst_n; memory contents and error ranges are kept */
void mrs_model_reset(mrs_model *model);

/* APB access; returns the PSLVERR the block must give */
int mrs_model_apb_write(mrs_model *model, uint32_t addr, uint32_t data, uint32_t strb);
int mrs_model_apb_read(mrs_model *model, uint32_t addr, uint32_t *data);

/* Accepted stream beat */
void mrs_model_stream_beat(mrs_model *model, uint64_t data, uint32_t user, uint32_t last);

/*
 * Frame done: call it when the write response (OKAY or error) of the frame's
 * summary returns, after the APB access that completes in the same cycle. It
 * releases the frame's table set and slot, and for a frame with the tone on it
 * sets the STT registers and, after a failed check, IRQ_STATUS.SELFTEST. A
 * generated frame waiting for that slot, and then a frame start, is admitted
 * inside this call with the set armed at that moment, and the beats held behind
 * it are judged. The block admits that frame a few cycles after the
 * response, so a commit that completes in between is given to the waiting frame
 * by the block and to the next frame by the model. Without this call the model
 * admits no frame after the second.
 */
void mrs_model_frame_done(mrs_model *model, uint32_t frame);

/* Memory answers accesses in [lo, hi) with an error; kind 1 reads, 2 writes, 3 both */
void mrs_model_error_range(mrs_model *model, uint64_t lo, uint64_t hi, uint32_t kind);
void mrs_model_clear_error_ranges(mrs_model *model);

/* Memory drops writes to [lo, hi) while answering OKAY (preloaded regions) */
void mrs_model_protect_range(mrs_model *model, uint64_t lo, uint64_t hi);

/* Memory returns every 32-byte beat read from [lo, hi) with bits 3:0 set to 15 (a BFP
   exponent above 9) and keeps the stored data; cleared with the error ranges */
void mrs_model_corrupt_range(mrs_model *model, uint64_t lo, uint64_t hi);

/* Model memory image */
void mrs_model_mem_write(mrs_model *model, uint64_t addr, const uint8_t *data, uint64_t bytes);
void mrs_model_mem_read(mrs_model *model, uint64_t addr, uint8_t *data, uint64_t bytes);

/* Ring entries in write order since the last reset */
uint32_t mrs_model_entry_count(const mrs_model *model);
int mrs_model_entry(const mrs_model *model, uint32_t index, uint32_t *words);

/* Frames admitted since the last reset (a waiting frame start is not counted), and
   two-target requests of a frame */
uint32_t mrs_model_frame_count(const mrs_model *model);
uint32_t mrs_model_frame_requests(const mrs_model *model, uint32_t frame);

/* Context of an admitted frame; returns 0 when the frame is unknown */
int mrs_model_frame_config(const mrs_model *model, uint32_t frame, uint32_t *cfg);

/* Velocity disambiguation words of an admitted frame (MRS_VEL_WORDS); returns 0 when
   the frame is unknown */
int mrs_model_frame_vel_config(const mrs_model *model, uint32_t frame, uint32_t *vel);

/* Tag of the kept map: returns valid, and gives the stream frame count and rows of
   the frame that wrote it */
int mrs_model_vel_tag(const mrs_model *model, uint32_t *frame, uint32_t *rows);

/* Self-test of an admitted frame: info[0] generated, info[1] stream frame count, info[2]
   tone on, info[3] the STT_STATUS value it gives once its summary exists (0 before);
   returns 0 when the frame is unknown */
int mrs_model_frame_info(const mrs_model *model, uint32_t frame, uint32_t *info);

/* Self-test words of an admitted frame (MRS_TONE_WORDS); returns 0 when unknown */
int mrs_model_frame_tone_config(const mrs_model *model, uint32_t frame, uint32_t *tone);

/* Range-cube, Doppler-cube and records signatures of an admitted frame whose summary
   exists, with the tone on or off; returns 0 when unknown */
int mrs_model_frame_signatures(const mrs_model *model, uint32_t frame, uint32_t *sig);

/*
 * Write data of the frames admitted while keeping is on, for an independent CRC: kind
 * MRS_SIG_RC and MRS_SIG_DC give the 128-byte cube units in the order of the
 * signature, MRS_SIG_REC the 32-byte records with bits 28:0 zero. Returns the number
 * of bytes kept and copies up to bytes of them to data when data is not NULL.
 */
void mrs_model_keep_writes(mrs_model *model, int on);
uint64_t mrs_model_frame_writes(const mrs_model *model, uint32_t frame, uint32_t kind,
                                uint8_t *data, uint64_t bytes);

/* Whether a CTRL.SELFTEST request is pending */
int mrs_model_selftest_pending(const mrs_model *model);

/* Whether the model holds the pending set armed */
int mrs_model_armed(const mrs_model *model);

/* Counter or status register as the model predicts it, at a quiet point */
uint32_t mrs_model_register(const mrs_model *model, uint32_t addr);

#ifdef __cplusplus
}
#endif

#endif
