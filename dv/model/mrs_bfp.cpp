// Block-floating-point encoder and decoder

#include "mrs_model_int.h"

using namespace mrs;

namespace {

const int kExpMax = 9;

// Floor division for a positive divisor
int64_t floor_div(int64_t num, int64_t den) {
  const int64_t q = num / den;
  return (num % den != 0 && num < 0) ? q - 1 : q;
}

// Rounded mantissa floor(c / s + 1/2) with s = d 2^(e - 3), in exact integers
int64_t mantissa(int64_t c, int e, int64_t d) {
  return floor_div(16 * c + (d << e), d << (e + 1));
}

bool fits(const int64_t *c, int e, int64_t d) {
  for (int k = 0; k < 2 * MRS_N_RX; k++) {
    const int64_t m = mantissa(c[k], e, d);
    if (m < -64 || m > 63) return false;
  }
  return true;
}

}  // namespace

extern "C" {

void mrs_bfp_encode(const int16_t *i, const int16_t *q, uint32_t *block) {
  int64_t c[2 * MRS_N_RX];
  for (int x = 0; x < MRS_N_RX; x++) {
    c[2 * x] = i[x];
    c[2 * x + 1] = q[x];
  }

  // Take the first scale in step order at which every mantissa fits
  int e = 0, f = 0;
  while (!fits(c, e, 8 + f)) {
    if (++f == 8) {
      f = 0;
      e++;
    }
  }

  for (int w = 0; w < MRS_BFP_BLOCK_WORDS; w++) block[w] = 0;
  block[0] = uint32_t(e) | (uint32_t(f) << 4);
  for (int k = 0; k < 2 * MRS_N_RX; k++) {
    const uint32_t m = uint32_t(mantissa(c[k], e, 8 + f)) & 0x7F;
    const int bit = 32 + 7 * k;
    block[bit / 32] |= m << (bit % 32);
    if (bit % 32 > 25) block[bit / 32 + 1] |= m >> (32 - bit % 32);
  }
}

int mrs_bfp_decode(const uint32_t *block, int16_t *i, int16_t *q) {
  const int e = int(block[0] & 0xF);
  const int64_t d = 8 + ((block[0] >> 4) & 7);
  if (e > kExpMax) {
    for (int x = 0; x < MRS_N_RX; x++) i[x] = q[x] = 0;
    return 1;
  }
  for (int k = 0; k < 2 * MRS_N_RX; k++) {
    const int bit = 32 + 7 * k;
    uint64_t raw = block[bit / 32] >> (bit % 32);
    if (bit % 32 > 25) raw |= uint64_t(block[bit / 32 + 1]) << (32 - bit % 32);
    const int64_t m = sign_extend(raw, 7);
    const int16_t x = static_cast<int16_t>(saturate((m * d * (int64_t(1) << e) + 4) >> 3, 16));
    if (k & 1)
      q[k / 2] = x;
    else
      i[k / 2] = x;
  }
  return 0;
}

}  // extern "C"
