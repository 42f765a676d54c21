// Single- and two-target DML model

#include <algorithm>

#include "mrs_model_int.h"

using namespace mrs;

namespace {

const int kStages = 14;
const uint64_t kKsq = 88861;

int bit_length(uint64_t value) { return value ? leading_one(value) + 1 : 0; }

uint64_t power_of(int64_t re, int64_t im) {
  return static_cast<uint64_t>((re * re) >> 2) + static_cast<uint64_t>((im * im) >> 2);
}

// Direction word d[s][m] from its bit planes
uint32_t direction_word(const uint32_t *table, int s, int m) {
  uint32_t word = 0;
  for (int p = 0; p < 16; p++) {
    const uint32_t plane = table[32 * s + 2 * p + (m >> 5)];
    word |= ((plane >> (m & 31)) & 1) << p;
  }
  return word;
}

}  // namespace

extern "C" uint32_t mrs_table_words(uint32_t id) {
  static const uint32_t words[MRS_TBL_COUNT] = {256, 128, 12, 72, 192, 8192, 65536};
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
  // Block exponent and normalized row
  uint32_t bits = 0;
  for (int m = 0; m < MRS_N_AZ; m++) {
    bits |= static_cast<uint32_t>(row_i[m] ^ (row_i[m] >> 19)) & 0x7FFFF;
    bits |= static_cast<uint32_t>(row_q[m] ^ (row_q[m] >> 19)) & 0x7FFFF;
  }
  const int b = 15 - bit_length(bits);
  int64_t x[MRS_N_AZ], y[MRS_N_AZ];
  for (int m = 0; m < MRS_N_AZ; m++) {
    x[m] = b >= 0 ? int64_t(row_i[m]) * (int64_t(1) << b) : int64_t(row_i[m]) >> -b;
    y[m] = b >= 0 ? int64_t(row_q[m]) * (int64_t(1) << b) : int64_t(row_q[m]) >> -b;
  }

  // Row energy in the scale of P_s
  uint64_t e_raw = 0;
  for (int m = 0; m < MRS_N_AZ; m++)
    e_raw += static_cast<uint64_t>(int64_t(row_i[m]) * row_i[m] + int64_t(row_q[m]) * row_q[m]);
  const uint64_t e_norm = b >= 0 ? e_raw << (2 * b) : e_raw >> (-2 * b);
  const uint64_t energy = static_cast<uint64_t>((static_cast<unsigned __int128>(e_norm) * kKsq) >> 23);

  // CORDIC rotation and adder tree for every steering vector
  uint64_t power[MRS_N_STEER];
  for (int s = 0; s < MRS_N_STEER; s++) {
    int64_t sum_i = 0, sum_q = 0;
    for (int m = 0; m < MRS_N_AZ; m++) {
      const uint32_t d = direction_word(direction, s, m);
      int64_t a, bb;
      switch ((d >> 14) & 3) {
        case 0: a = 4 * x[m]; bb = 4 * y[m]; break;
        case 1: a = 4 * y[m]; bb = -4 * x[m]; break;
        case 2: a = -4 * x[m]; bb = -4 * y[m]; break;
        default: a = -4 * y[m]; bb = 4 * x[m]; break;
      }
      for (int i = 0; i < kStages; i++) {
        const int64_t a_shift = a >> i, b_shift = bb >> i;
        if ((d >> i) & 1) {
          a -= b_shift;
          bb += a_shift;
        } else {
          a += b_shift;
          bb -= a_shift;
        }
      }
      sum_i += a;
      sum_q += bb;
    }
    const int64_t r_i = round_shift(sum_i, 8), r_q = round_shift(sum_q, 8);
    products[2 * s] = r_i;
    products[2 * s + 1] = r_q;
    power[s] = power_of(r_i, r_q);
  }

  // Argmax and parabolic refinement
  int best = 0;
  for (int s = 1; s < MRS_N_STEER; s++)
    if (power[s] > power[best]) best = s;
  const uint64_t pb = power[best];
  uint32_t edge = 0;
  int32_t frac = 0;
  uint64_t p1 = pb;
  if (best == 0 || best == MRS_N_STEER - 1) {
    edge = 1;
  } else {
    const uint64_t pa = power[best - 1], pc = power[best + 1];
    const uint64_t big_d = 2 * pb - pa - pc;
    const uint64_t nm = pc > pa ? pc - pa : pa - pc;
    uint64_t mag = 0;
    if (big_d != 0) {
      const int h = std::max(0, bit_length(big_d) - 16);
      const uint64_t q = (256 * (nm >> h)) / (big_d >> h);
      mag = (q + 1) >> 1;
    }
    frac = pc > pa ? static_cast<int32_t>(std::min<uint64_t>(mag, 127)) : -static_cast<int32_t>(mag);
    p1 = pb + (nm * mag) / 1024;
  }

  // Residual test and request cap
  const uint64_t r1 = energy > p1 ? energy - p1 : 0;
  const uint64_t noise_value = mrs_nci_decode(noise & 0xFFFF);
  const uint64_t tau_n = cfg[MRS_CFG_DML_TAU_NOISE] & 0xFFFF;
  const uint64_t tau_1 = cfg[MRS_CFG_DML_TAU1] & 0xFFFF;
  const uint64_t cap = cfg[MRS_CFG_DML_REQ_CAP] & 0x1FFF;
  unsigned __int128 noise_term = static_cast<unsigned __int128>(tau_n) * noise_value;
  const int shift = 2 * (b - ddm_exp) - 12;
  noise_term = shift >= 0 ? noise_term << shift : noise_term >> -shift;
  const bool wanted = !read_error && !edge && (static_cast<unsigned __int128>(r1) << 16) >
                                         static_cast<unsigned __int128>(tau_1) * energy &&
                      static_cast<unsigned __int128>(r1) > noise_term;
  uint32_t requested = 0, capped = 0;
  if (wanted) {
    if (requests < cap)
      requested = 1;
    else
      capped = 1;
  }

  scalars[0] = b;
  scalars[1] = static_cast<int64_t>(energy);
  scalars[2] = static_cast<int64_t>(p1);
  scalars[3] = best;
  if (read_error) return 0;
  return mrs_dml1_pack(static_cast<uint32_t>(best), frac, edge, requested, capped);
}

extern "C" uint64_t mrs_dml2(const uint32_t *cfg, const uint32_t *pair, const int64_t *products,
                             const int64_t *scalars) {
  const uint64_t energy = static_cast<uint64_t>(scalars[1]);
  const uint64_t p1 = static_cast<uint64_t>(scalars[2]);
  const uint64_t tau_2 = cfg[MRS_CFG_DML_TAU2] & 0xFFFF;

  // Pair costs in row, then offset order
  uint64_t best_cost = 0;
  int best_a = -1, best_c = -1;
  for (int a = 0; a < MRS_N_STEER; a++) {
    const int offsets = a < 128 ? 128 : 127;
    const int64_t ra_i = products[2 * a], ra_q = products[2 * a + 1];
    const uint64_t pa = power_of(ra_i, ra_q);
    for (int t = 0; t < offsets; t++) {
      const int c = (a + 1 + t) % MRS_N_STEER;
      const uint32_t entry = 128 * a + t;
      const int64_t beta_i = sample_i(pair[2 * entry]), beta_q = sample_q(pair[2 * entry]);
      const uint64_t gain = pair[2 * entry + 1] & 0xFFFF;
      const int64_t rc_i = products[2 * c], rc_q = products[2 * c + 1];
      const int64_t v_i = saturate(round_shift(beta_i * rc_i - beta_q * rc_q, 15), 18);
      const int64_t v_q = saturate(round_shift(beta_i * rc_q + beta_q * rc_i, 15), 18);
      const int64_t w = ra_i * v_i + ra_q * v_q;
      const int64_t sigma = std::max<int64_t>(
          static_cast<int64_t>(pa + power_of(rc_i, rc_q)) - (w >> 1), 0);
      const uint64_t cost =
          std::min<uint64_t>((static_cast<uint64_t>(sigma) * gain) >> 11, 0xFFFFFFFFull);
      if (best_a < 0 || cost > best_cost) {
        best_cost = cost;
        best_a = a;
        best_c = c;
      }
    }
  }

  // One-versus-two decision
  const uint64_t r1 = energy > p1 ? energy - p1 : 0;
  const uint64_t r2 = energy > best_cost ? energy - best_cost : 0;
  const bool two = static_cast<unsigned __int128>(r1) << 12 >
                   static_cast<unsigned __int128>(tau_2) * r2;
  return mrs_dml2_pack(two ? 1 : 0, static_cast<uint32_t>(std::min(best_a, best_c)),
                       static_cast<uint32_t>(std::max(best_a, best_c)));
}
