// Single- and two-target DML model

#include <algorithm>

#include "mrs_model_int.h"

namespace mrs {

namespace {

const int kStages = 14;

int bit_length(uint64_t value) { return value ? leading_one(value) + 1 : 0; }

}  // namespace

int dml_block_exponent(const int32_t *elem_i, const int32_t *elem_q, int count) {
  uint32_t bits = 0;
  for (int m = 0; m < count; m++) {
    bits |= static_cast<uint32_t>(elem_i[m] ^ (elem_i[m] >> 19)) & 0x7FFFF;
    bits |= static_cast<uint32_t>(elem_q[m] ^ (elem_q[m] >> 19)) & 0x7FFFF;
  }
  return 15 - bit_length(bits);
}

int64_t dml_normalize(int32_t value, int b) {
  return b >= 0 ? int64_t(value) * (int64_t(1) << b) : int64_t(value) >> -b;
}

uint64_t dml_energy_norm(const int32_t *elem_i, const int32_t *elem_q, int count, int b) {
  uint64_t e_raw = 0;
  for (int m = 0; m < count; m++)
    e_raw += static_cast<uint64_t>(int64_t(elem_i[m]) * elem_i[m] +
                                   int64_t(elem_q[m]) * elem_q[m]);
  return b >= 0 ? e_raw << (2 * b) : e_raw >> (-2 * b);
}

uint32_t dml_direction_word(const uint32_t *planes, int stride, int halves, int s, int m) {
  uint32_t word = 0;
  for (int p = 0; p < 16; p++) {
    const uint32_t plane = planes[stride * s + halves * p + (m >> 5)];
    word |= ((plane >> (m & 31)) & 1) << p;
  }
  return word;
}

void dml_rotate(int64_t x, int64_t y, uint32_t direction, int64_t &a, int64_t &b) {
  switch ((direction >> 14) & 3) {
    case 0: a = 4 * x; b = 4 * y; break;
    case 1: a = 4 * y; b = -4 * x; break;
    case 2: a = -4 * x; b = -4 * y; break;
    default: a = -4 * y; b = 4 * x; break;
  }
  for (int i = 0; i < kStages; i++) {
    const int64_t a_shift = a >> i, b_shift = b >> i;
    if ((direction >> i) & 1) {
      a -= b_shift;
      b += a_shift;
    } else {
      a += b_shift;
      b -= a_shift;
    }
  }
}

uint64_t dml_power(int64_t re, int64_t im) {
  return static_cast<uint64_t>((re * re) >> 2) + static_cast<uint64_t>((im * im) >> 2);
}

DmlPeak dml_peak(const uint64_t *power, int count) {
  DmlPeak peak = {0, 0, 0, 0};
  for (int s = 1; s < count; s++)
    if (power[s] > power[peak.index]) peak.index = s;
  const int best = peak.index;
  const uint64_t pb = power[best];
  peak.p1 = pb;
  if (best == 0 || best == count - 1) {
    peak.edge_hit = 1;
    return peak;
  }

  // Parabola through the neighbours
  const uint64_t pa = power[best - 1], pc = power[best + 1];
  const uint64_t big_d = 2 * pb - pa - pc;
  const uint64_t nm = pc > pa ? pc - pa : pa - pc;
  uint64_t mag = 0;
  if (big_d != 0) {
    const int h = std::max(0, bit_length(big_d) - 16);
    const uint64_t q = (256 * (nm >> h)) / (big_d >> h);
    mag = (q + 1) >> 1;
  }
  peak.frac = pc > pa ? static_cast<int32_t>(std::min<uint64_t>(mag, 127))
                      : -static_cast<int32_t>(mag);
  peak.p1 = pb + (nm * mag) / 1024;
  return peak;
}

unsigned __int128 dml_noise_term(uint32_t tau_noise, uint32_t noise, int b, int ddm_exp) {
  unsigned __int128 term = static_cast<unsigned __int128>(tau_noise) * mrs_nci_decode(noise & 0xFFFF);
  const int shift = 2 * (b - ddm_exp) - 12;
  return shift >= 0 ? term << shift : term >> -shift;
}

bool dml_residual_high(uint64_t r1, uint64_t energy, uint32_t tau_1,
                       unsigned __int128 noise_term) {
  return (static_cast<unsigned __int128>(r1) << 16) >
             static_cast<unsigned __int128>(tau_1) * energy &&
         static_cast<unsigned __int128>(r1) > noise_term;
}

uint64_t dml_pair_cost(const int64_t *row, const int64_t *other, uint32_t beta, uint64_t gain,
                       int gain_frac) {
  const int64_t beta_i = sample_i(beta), beta_q = sample_q(beta);
  const int64_t v_i = saturate(round_shift(beta_i * other[0] - beta_q * other[1], 15), 18);
  const int64_t v_q = saturate(round_shift(beta_i * other[1] + beta_q * other[0], 15), 18);
  const int64_t w = row[0] * v_i + row[1] * v_q;
  const int64_t sigma = std::max<int64_t>(
      static_cast<int64_t>(dml_power(row[0], row[1]) + dml_power(other[0], other[1])) - (w >> 1),
      0);
  return std::min<uint64_t>((static_cast<uint64_t>(sigma) * gain) >> gain_frac, 0xFFFFFFFFull);
}

bool dml_two_targets(uint64_t r1, uint64_t energy, uint64_t c2, uint32_t tau_2) {
  const uint64_t r2 = energy > c2 ? energy - c2 : 0;
  return (static_cast<unsigned __int128>(r1) << 12) > static_cast<unsigned __int128>(tau_2) * r2;
}

}  // namespace mrs

using namespace mrs;

namespace {

const uint64_t kKsq = 88861;

}  // namespace

extern "C" uint32_t mrs_table_words(uint32_t id) {
  static const uint32_t words[MRS_TBL_COUNT] = {256, 128, 12, 72, 192, 8192, 65536, 1024, 4096};
  if (id == MRS_TBL_TONE_WEIGHT) return MRS_N_CH;
  return id < MRS_TBL_COUNT ? words[id] : 0;
}

extern "C" uint64_t mrs_dml1(const uint32_t *cfg, const uint32_t *direction,
                             const int32_t *row_i, const int32_t *row_q, uint32_t noise,
                             uint32_t read_error, uint32_t requests, int64_t *products,
                             int64_t *scalars) {
  return mrs_dml1_ddm(cfg, direction, row_i, row_q, noise, read_error, requests, products,
                      scalars, 0);
}

extern "C" uint64_t mrs_dml1_ddm(const uint32_t *cfg, const uint32_t *direction,
                                 const int32_t *row_i, const int32_t *row_q, uint32_t noise,
                                 uint32_t read_error, uint32_t requests, int64_t *products,
                                 int64_t *scalars, int32_t ddm_exp) {
  // Block exponent, normalized row and energy
  const int b = dml_block_exponent(row_i, row_q, MRS_N_AZ);
  int64_t x[MRS_N_AZ], y[MRS_N_AZ];
  for (int m = 0; m < MRS_N_AZ; m++) {
    x[m] = dml_normalize(row_i[m], b);
    y[m] = dml_normalize(row_q[m], b);
  }
  const uint64_t e_norm = dml_energy_norm(row_i, row_q, MRS_N_AZ, b);
  const uint64_t energy =
      static_cast<uint64_t>((static_cast<unsigned __int128>(e_norm) * kKsq) >> 23);

  // Rotate and sum for every steering vector
  uint64_t power[MRS_N_STEER];
  for (int s = 0; s < MRS_N_STEER; s++) {
    int64_t sum_i = 0, sum_q = 0;
    for (int m = 0; m < MRS_N_AZ; m++) {
      int64_t a, bb;
      dml_rotate(x[m], y[m], dml_direction_word(direction, 32, 2, s, m), a, bb);
      sum_i += a;
      sum_q += bb;
    }
    const int64_t r_i = round_shift(sum_i, 8), r_q = round_shift(sum_q, 8);
    products[2 * s] = r_i;
    products[2 * s + 1] = r_q;
    power[s] = dml_power(r_i, r_q);
  }

  // Argmax, residual test and request cap
  const DmlPeak peak = dml_peak(power, MRS_N_STEER);
  const uint64_t r1 = energy > peak.p1 ? energy - peak.p1 : 0;
  const unsigned __int128 noise_term =
      dml_noise_term(cfg[MRS_CFG_DML_TAU_NOISE] & 0xFFFF, noise, b, ddm_exp);
  const bool wanted = !read_error && !peak.edge_hit &&
                      dml_residual_high(r1, energy, cfg[MRS_CFG_DML_TAU1] & 0xFFFF, noise_term);
  const uint32_t cap = cfg[MRS_CFG_DML_REQ_CAP] & 0x1FFF;
  uint32_t requested = 0, capped = 0;
  if (wanted) {
    if (requests < cap)
      requested = 1;
    else
      capped = 1;
  }

  scalars[0] = b;
  scalars[1] = static_cast<int64_t>(energy);
  scalars[2] = static_cast<int64_t>(peak.p1);
  scalars[3] = peak.index;
  if (read_error) return 0;
  return mrs_dml1_pack(static_cast<uint32_t>(peak.index), peak.frac, peak.edge_hit, requested,
                       capped);
}

extern "C" uint64_t mrs_dml2(const uint32_t *cfg, const uint32_t *pair, const int64_t *products,
                             const int64_t *scalars) {
  const uint64_t energy = static_cast<uint64_t>(scalars[1]);
  const uint64_t p1 = static_cast<uint64_t>(scalars[2]);

  // Pair costs in row, then offset order
  uint64_t best_cost = 0;
  int best_a = -1, best_c = -1;
  for (int a = 0; a < MRS_N_STEER; a++) {
    const int offsets = a < 128 ? 128 : 127;
    for (int t = 0; t < offsets; t++) {
      const int c = (a + 1 + t) % MRS_N_STEER;
      const uint32_t entry = 128 * a + t;
      const uint64_t cost = dml_pair_cost(products + 2 * a, products + 2 * c, pair[2 * entry],
                                          pair[2 * entry + 1] & 0xFFFF, 11);
      if (best_a < 0 || cost > best_cost) {
        best_cost = cost;
        best_a = a;
        best_c = c;
      }
    }
  }

  // One-versus-two decision
  const uint64_t r1 = energy > p1 ? energy - p1 : 0;
  const bool two = dml_two_targets(r1, energy, best_cost, cfg[MRS_CFG_DML_TAU2] & 0xFFFF);
  return mrs_dml2_pack(two ? 1 : 0, static_cast<uint32_t>(std::min(best_a, best_c)),
                       static_cast<uint32_t>(std::max(best_a, best_c)));
}
