// Reference model internals

#ifndef MRS_MODEL_INT_H
#define MRS_MODEL_INT_H

#include <cstdint>

#include "mrs_model.h"

namespace mrs {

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

}  // namespace mrs

#endif
