// DDM demultiplexer model

#include <cmath>

#include "mrs_model_int.h"

using namespace mrs;

namespace {

struct Twiddle {
  int64_t i;
  int64_t q;
};

// Twiddles round(65536 cos), round(-65536 sin) of 2 pi k / m
Twiddle twiddle(uint32_t m, uint32_t k) {
  const double angle = 2.0 * M_PI * k / m;
  return {std::llround(65536.0 * std::cos(angle)), std::llround(-65536.0 * std::sin(angle))};
}

int bit_length(uint64_t value) { return value ? leading_one(value) + 1 : 0; }

}  // namespace

extern "C" void mrs_ddm_demux(uint32_t m, uint32_t n_ddm, uint32_t weak_factor, uint32_t doppler,
                              const uint32_t *snapshot, uint32_t *out, int32_t *info) {
  int64_t sum_i[MRS_N_TX_MAX][MRS_N_RX] = {}, sum_q[MRS_N_TX_MAX][MRS_N_RX] = {};
  doppler &= MRS_N_DOPPLER - 1;
  const int32_t folded = doppler < 64 ? int32_t(doppler) : int32_t(doppler) - 128;

  // Give a sub-band count outside 2 to 12 the result of a failed read
  for (int v = 0; v < MRS_N_CH; v++) out[v] = 0;
  info[0] = info[1] = info[2] = 0;
  info[3] = folded;
  if (m < 2 || m > MRS_N_TX_MAX) return;

  // Exact sums across the slots
  uint64_t magnitude = 0;
  for (uint32_t q = 0; q < m; q++) {
    for (int r = 0; r < MRS_N_RX; r++) {
      int64_t a_i = 0, a_q = 0;
      for (uint32_t p = 0; p < m; p++) {
        const Twiddle w = twiddle(m, (p * q) % m);
        const int64_t x_i = sample_i(snapshot[MRS_N_RX * p + r]);
        const int64_t x_q = sample_q(snapshot[MRS_N_RX * p + r]);
        a_i += x_i * w.i - x_q * w.q;
        a_q += x_i * w.q + x_q * w.i;
      }
      sum_i[q][r] = a_i;
      sum_q[q][r] = a_q;
      magnitude |= static_cast<uint64_t>(a_i ^ (a_i >> 63));
      magnitude |= static_cast<uint64_t>(a_q ^ (a_q >> 63));
    }
  }

  // Shift and exponent
  const int bits = bit_length(magnitude);
  const int shift = bits > 14 ? bits - 14 : 0;
  const int exponent = shift - 16;

  // Scale and band power
  int64_t x_i[MRS_N_TX_MAX][MRS_N_RX] = {}, x_q[MRS_N_TX_MAX][MRS_N_RX] = {};
  uint64_t power[MRS_N_TX_MAX] = {};
  for (uint32_t q = 0; q < m; q++) {
    power[q] = 0;
    for (int r = 0; r < MRS_N_RX; r++) {
      x_i[q][r] = round_shift(sum_i[q][r], shift);
      x_q[q][r] = round_shift(sum_q[q][r], shift);
      power[q] += static_cast<uint64_t>(x_i[q][r] * x_i[q][r] + x_q[q][r] * x_q[q][r]);
    }
  }

  // Empty-band power of every rotation
  uint64_t empty[MRS_N_TX_MAX] = {};
  for (uint32_t c = 0; c < m; c++) {
    empty[c] = 0;
    for (uint32_t t = n_ddm; t < m; t++) empty[c] += power[(c + t) % m];
  }

  // Pick the lowest best rotation and the second best
  uint32_t rotation = 0;
  for (uint32_t c = 1; c < m; c++)
    if (empty[c] < empty[rotation]) rotation = c;
  uint64_t second = UINT64_MAX;
  for (uint32_t c = 0; c < m; c++)
    if (c != rotation && empty[c] < second) second = empty[c];
  const uint64_t best = empty[rotation];
  const int weak = second * 256 <= static_cast<uint64_t>(weak_factor & 0xFFFF) * best;

  // Reorder the channels by transmitter
  for (uint32_t t = 0; t < n_ddm && t < m; t++) {
    const uint32_t q = (rotation + t) % m;
    for (int r = 0; r < MRS_N_RX; r++)
      out[MRS_N_RX * t + r] = sample_pack(static_cast<int32_t>(x_i[q][r]),
                                          static_cast<int32_t>(x_q[q][r]));
  }

  // Unfold the Doppler index
  int32_t full = folded + 128 * int32_t(rotation);
  if (full >= 64 * int32_t(m)) full -= 128 * int32_t(m);

  info[0] = int32_t(rotation);
  info[1] = exponent;
  info[2] = weak;
  info[3] = full;
}
