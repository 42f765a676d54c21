// Point-cloud writer entries and packed words

#include "mrs_model_int.h"

using namespace mrs;

extern "C" {

uint64_t mrs_det_pack(uint32_t range, uint32_t doppler, uint32_t snr, uint32_t noise) {
  return (uint64_t(range & 0xFF) << 32) | (uint64_t(doppler & 0x7F) << 25) |
         (uint64_t(snr & 0x1FF) << 16) | (noise & 0xFFFF);
}

uint64_t mrs_bf_pack(uint32_t az_beam, uint32_t el_beam, int32_t el_frac, uint32_t beam_snr) {
  return (uint64_t(az_beam & 0x3F) << 20) | (uint64_t(el_beam & 7) << 17) |
         (uint64_t(uint32_t(el_frac) & 0xFF) << 9) | (beam_snr & 0x1FF);
}

uint64_t mrs_dml1_pack(uint32_t index, int32_t frac, uint32_t edge_hit, uint32_t requested,
                       uint32_t capped) {
  return (uint64_t(index & 0xFF) << 11) | (uint64_t(uint32_t(frac) & 0xFF) << 3) |
         ((edge_hit & 1) << 2) | ((requested & 1) << 1) | (capped & 1);
}

uint64_t mrs_dml2_pack(uint32_t two, uint32_t index_a, uint32_t index_b) {
  return (uint64_t(two & 1) << 16) | (uint64_t(index_a & 0xFF) << 8) | (index_b & 0xFF);
}

uint64_t mrs_dmle_pack(uint32_t count, uint32_t index, int32_t frac, uint32_t index2,
                       uint32_t edge_hit) {
  return (uint64_t(count & 3) << 21) | (uint64_t(index & 0x3F) << 15) |
         (uint64_t(uint32_t(frac) & 0xFF) << 7) | (uint64_t(index2 & 0x3F) << 1) | (edge_hit & 1);
}

void mrs_pcw_record_full(uint32_t frame, uint32_t seq, uint64_t det, uint64_t bf,
                         uint64_t dml1, uint64_t dml2, uint32_t frame_flags,
                         uint32_t read_error, uint32_t *words, uint32_t format_error,
                         const int32_t *ddm, uint64_t dmle) {
  const uint32_t range = uint32_t(det >> 32) & 0xFF;
  const uint32_t doppler = uint32_t(det >> 25) & 0x7F;
  const uint32_t cfar_snr = uint32_t(det >> 16) & 0x1FF;
  const uint32_t noise = uint32_t(det) & 0xFFFF;
  const uint32_t el_beam = uint32_t(bf >> 17) & 7;
  const uint32_t el_frac = uint32_t(bf >> 9) & 0xFF;
  const uint32_t beam_snr = uint32_t(bf) & 0x1FF;
  uint32_t index = uint32_t(dml1 >> 11) & 0xFF;
  uint32_t frac = uint32_t(dml1 >> 3) & 0xFF;
  const uint32_t edge = uint32_t(dml1 >> 2) & 1;
  const uint32_t requested = uint32_t(dml1 >> 1) & 1;
  const uint32_t capped = uint32_t(dml1) & 1;
  const bool two = requested && ((dml2 >> 16) & 1);
  uint32_t index2 = 0;
  uint32_t count = 1;
  uint32_t flags = (frame_flags & 0x30) | (requested << 2) | (capped << 3);

  // Pair, single target or failed read
  if (two) {
    index = uint32_t(dml2 >> 8) & 0xFF;
    index2 = uint32_t(dml2) & 0xFF;
    frac = 0;
    count = 2;
  } else if (edge) {
    flags |= 1;
    frac = 0;
  }
  if (format_error) {
    read_error = 1;
    flags |= 1u << 6;
  }
  if (read_error) {
    flags = (flags & ~1u) | 2;
    index = frac = index2 = 0;
    count = 1;
  }

  for (int w = 0; w < MRS_ENTRY_WORDS; w++) words[w] = 0;
  words[0] = (frame & 0xFFFF) | ((seq & 0x1FFF) << 16) | (1u << 30);
  words[1] = range | (doppler << 8) | (count << 16) | (flags << 24);
  words[2] = index | (frac << 8) | (index2 << 16);
  words[3] = read_error ? 0 : (el_beam | (el_frac << 8) | (beam_snr << 16));
  words[4] = cfar_snr | (noise << 16);

  // DDM demultiplexer result
  if (ddm) {
    words[1] |= (uint32_t(ddm[2]) & 1) << 31;
    words[5] = (uint32_t(ddm[3]) & 0xFFF) | ((uint32_t(ddm[0]) & 0xF) << 16) |
               ((uint32_t(ddm[1]) & 0x1F) << 24);
  }

  // Elevation DML result
  if (!read_error) {
    const uint32_t el_count = uint32_t(dmle >> 21) & 3;
    const uint32_t el_index = uint32_t(dmle >> 15) & 0x3F;
    const uint32_t el_frac = uint32_t(dmle >> 7) & 0xFF;
    const uint32_t el_index2 = uint32_t(dmle >> 1) & 0x3F;
    const uint32_t el_edge = uint32_t(dmle) & 1;
    words[6] = el_count | (el_edge << 2) | (el_index << 8) | (el_frac << 16) | (el_index2 << 24);
  }
}

void mrs_pcw_record_vel(uint32_t frame, uint32_t seq, uint64_t det, uint64_t bf,
                        uint64_t dml1, uint64_t dml2, uint32_t frame_flags,
                        uint32_t read_error, uint32_t *words, uint32_t format_error,
                        const int32_t *ddm, uint64_t dmle, uint32_t vel_on, uint32_t vel) {
  mrs_pcw_record_full(frame, seq, det, bf, dml1, dml2, frame_flags, read_error, words,
                      format_error, ddm, dmle);
  if (!vel_on) return;

  // Unwrapped Doppler index and the flags, whatever the snapshot read gave
  const int32_t doppler = int32_t(det >> 25) & 0x7F;
  const int32_t d_s = doppler < 64 ? doppler : doppler - 128;
  const int32_t k = static_cast<int32_t>(sign_extend(vel & 0x1F, 5));
  words[5] = (words[5] & ~0xFFFu) | (uint32_t(d_s + 128 * k) & 0xFFF);
  words[6] |= (((vel >> 6) & 1) << 30) | (((vel >> 5) & 1) << 31);
}

void mrs_pcw_record(uint32_t frame, uint32_t seq, uint64_t det, uint64_t bf, uint64_t dml1,
                    uint64_t dml2, uint32_t frame_flags, uint32_t read_error, uint32_t *words,
                    uint32_t format_error) {
  mrs_pcw_record_full(frame, seq, det, bf, dml1, dml2, frame_flags, read_error, words,
                      format_error, nullptr, 0);
}

void mrs_pcw_record_ddm(uint32_t frame, uint32_t seq, uint64_t det, uint64_t bf, uint64_t dml1,
                        uint64_t dml2, uint32_t frame_flags, uint32_t read_error, uint32_t *words,
                        uint32_t format_error, const int32_t *ddm) {
  mrs_pcw_record_full(frame, seq, det, bf, dml1, dml2, frame_flags, read_error, words,
                      format_error, ddm, 0);
}

void mrs_pcw_summary_full(uint32_t frame, uint32_t records, uint32_t total, uint32_t drops,
                          uint32_t failed_writes, uint32_t requests, uint32_t flags,
                          uint32_t range_sat, uint32_t doppler_sat, uint32_t read_errors,
                          uint32_t *words, uint32_t format_error, uint32_t ddm,
                          uint32_t dmle_on, uint32_t el_pairs) {
  for (int w = 0; w < MRS_ENTRY_WORDS; w++) words[w] = 0;
  words[0] = (frame & 0xFFFF) | ((records & 0x1FFF) << 16) | (2u << 30);
  words[1] = (records & 0x1FFF) | ((total & 0xFFFF) << 16);
  words[2] = (drops & 0xFFFF) | ((failed_writes & 0xFFFF) << 16);
  words[3] = (requests & 0x1FFF) | ((flags & 0xFF) << 16) | ((format_error & 1) << 24) |
             ((ddm & 1) << 25) | ((dmle_on & 1) << 26);
  words[4] = (range_sat & 0xFFFF) | ((doppler_sat & 0xFFFF) << 16);
  words[5] = (read_errors & 0xFFFF) | ((el_pairs & 0x1FFF) << 16);
}

void mrs_pcw_summary_vel(uint32_t frame, uint32_t records, uint32_t total, uint32_t drops,
                         uint32_t failed_writes, uint32_t requests, uint32_t flags,
                         uint32_t range_sat, uint32_t doppler_sat, uint32_t read_errors,
                         uint32_t *words, uint32_t format_error, uint32_t ddm,
                         uint32_t dmle_on, uint32_t el_pairs, uint32_t vel_on,
                         uint32_t vel_no_map, uint32_t vel_resolved) {
  mrs_pcw_summary_full(frame, records, total, drops, failed_writes, requests, flags, range_sat,
                       doppler_sat, read_errors, words, format_error, ddm, dmle_on, el_pairs);
  if (!vel_on) return;
  words[3] |= (1u << 27) | ((vel_no_map & 1) << 28);
  words[6] = vel_resolved & 0x1FFF;
}

void mrs_pcw_summary(uint32_t frame, uint32_t records, uint32_t total, uint32_t drops,
                     uint32_t failed_writes, uint32_t requests, uint32_t flags,
                     uint32_t range_sat, uint32_t doppler_sat, uint32_t read_errors,
                     uint32_t *words, uint32_t format_error) {
  mrs_pcw_summary_full(frame, records, total, drops, failed_writes, requests, flags, range_sat,
                       doppler_sat, read_errors, words, format_error, 0, 0, 0);
}

void mrs_pcw_summary_ddm(uint32_t frame, uint32_t records, uint32_t total, uint32_t drops,
                         uint32_t failed_writes, uint32_t requests, uint32_t flags,
                         uint32_t range_sat, uint32_t doppler_sat, uint32_t read_errors,
                         uint32_t *words, uint32_t format_error, uint32_t ddm) {
  mrs_pcw_summary_full(frame, records, total, drops, failed_writes, requests, flags, range_sat,
                       doppler_sat, read_errors, words, format_error, ddm, 0, 0);
}

void mrs_pcw_record_generated(uint32_t *words, uint32_t generated) {
  words[7] = (words[7] & ~1u) | (generated & 1);
}

void mrs_pcw_summary_selftest(uint32_t *words, uint32_t tone, uint32_t generated,
                              const uint32_t *sig, uint32_t cell_check) {
  const bool failed = sig[0] == MRS_SIG_FAILED || sig[1] == MRS_SIG_FAILED ||
                      sig[2] == MRS_SIG_FAILED || cell_check == MRS_CELL_FAILED;
  words[3] = (words[3] & 0x1FFFFFFFu) | ((tone & 1) << 29) | ((generated & 1) << 30) |
             (failed ? 1u << 31 : 0u);
  words[6] = (words[6] & ~0x073F0000u) | ((sig[0] & 3) << 16) | ((sig[1] & 3) << 18) |
             ((sig[2] & 3) << 20) | ((cell_check & 7) << 24);
}

}  // extern "C"
