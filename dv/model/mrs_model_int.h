// Reference model internals

#ifndef MRS_MODEL_INT_H
#define MRS_MODEL_INT_H

#include <cstdint>

#include "mrs_model.h"

namespace mrs {

// Width of a conditioned sample from ingest to the range FFT
constexpr int kCondBits = 17;

inline int32_t sample_i(uint32_t word) { return static_cast<int16_t>(word & 0xFFFF); }
inline int32_t sample_q(uint32_t word) { return static_cast<int16_t>(word >> 16); }

inline uint32_t sample_pack(int32_t i, int32_t q) {
  return (static_cast<uint32_t>(i) & 0xFFFF) | ((static_cast<uint32_t>(q) & 0xFFFF) << 16);
}

inline int64_t saturate(int64_t value, int bits) {
  const int64_t hi = (int64_t(1) << (bits - 1)) - 1;
  const int64_t lo = -(int64_t(1) << (bits - 1));
  return value > hi ? hi : (value < lo ? lo : value);
}

// Round: add half of the lowest kept bit, then shift right (ties to plus infinity)
inline int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + (int64_t(1) << (shift - 1))) >> shift;
}

inline int64_t sign_extend(uint64_t value, int bits) {
  const uint64_t sign = uint64_t(1) << (bits - 1);
  value &= (sign << 1) - 1;
  return static_cast<int64_t>((value ^ sign) - sign);
}

inline int leading_one(uint64_t value) {
  return value == 0 ? -1 : 63 - __builtin_clzll(value);
}

inline uint32_t field(uint32_t word, int hi, int lo) {
  return (word >> lo) & ((hi - lo == 31) ? 0xFFFFFFFFu : ((1u << (hi - lo + 1)) - 1));
}

uint32_t log2_entry(uint64_t value);

// Steps shared by DML1, DML2 and elevation DML

struct DmlPeak {
  int index;
  uint32_t edge_hit;
  int32_t frac;
  uint64_t p1;
};

int dml_block_exponent(const int32_t *elem_i, const int32_t *elem_q, int count);
int64_t dml_normalize(int32_t value, int b);
uint64_t dml_energy_norm(const int32_t *elem_i, const int32_t *elem_q, int count, int b);
uint32_t dml_direction_word(const uint32_t *planes, int stride, int halves, int s, int m);
void dml_rotate(int64_t x, int64_t y, uint32_t direction, int64_t &a, int64_t &b);
uint64_t dml_power(int64_t re, int64_t im);
DmlPeak dml_peak(const uint64_t *power, int count);
unsigned __int128 dml_noise_term(uint32_t tau_noise, uint32_t noise, int b, int ddm_exp);
bool dml_residual_high(uint64_t r1, uint64_t energy, uint32_t tau_1,
                       unsigned __int128 noise_term);
uint64_t dml_pair_cost(const int64_t *row, const int64_t *other, uint32_t beta, uint64_t gain,
                       int gain_frac);
bool dml_two_targets(uint64_t r1, uint64_t energy, uint64_t c2, uint32_t tau_2);

// Rotation of the TDM phase correction, shared with velocity disambiguation
void phase_rotation(uint32_t theta, int64_t &er, int64_t &ei);

// Velocity disambiguation: all 192 channels of a snapshot, channel v by word v >> 4
void vel_rotate_snapshot(int k, const uint32_t *phase_steps, uint32_t *snapshot);

// CFAR list; probe_detected tells whether the cell at map address probe is a detection
uint32_t cfar_scan(const uint32_t *cfg, const uint16_t *map, uint64_t *list, uint32_t *total,
                   uint32_t *drops, int probe, bool *probe_detected);

// Injected-tone self-test
void tone_sample(uint32_t theta, int32_t vi, int32_t vq, int32_t &ti, int32_t &tq);

struct ToneNoise {
  uint32_t state;
  void beat(uint32_t bits, int32_t *noise);
};

uint32_t crc32_update(uint32_t crc, const uint8_t *data, uint64_t bytes);

}  // namespace mrs

#endif
