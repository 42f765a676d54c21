// Elevation DML model

#include <algorithm>
#include <limits>

#include "mrs_model_int.h"

using namespace mrs;

namespace {

const uint64_t kKsq = 88861;
const int kPlanes = 16;
const int kOffsets = 32;

}  // namespace

extern "C" uint64_t mrs_dmle(const uint32_t *cfg, const uint32_t *direction, const uint32_t *pair,
                             const int32_t *elem_i, const int32_t *elem_q, uint32_t noise,
                             int32_t ddm_exp, uint32_t read_error, int64_t *products,
                             int64_t *scalars) {
  const uint32_t ctrl = cfg[MRS_CFG_DMLE_CTRL];
  const bool enable = ctrl & 1;
  const int length = std::min(static_cast<int>((ctrl >> 8) & 0xF), MRS_N_EL);
  int64_t own_products[2 * MRS_N_EL_STEER];
  int64_t own_scalars[11];
  if (!products) products = own_products;
  if (!scalars) scalars = own_scalars;

  // Subarray with the unpopulated elements as zero
  int32_t sub_i[MRS_N_EL] = {}, sub_q[MRS_N_EL] = {};
  for (int k = 0; k < length; k++) {
    sub_i[k] = elem_i[MRS_N_AZ + k];
    sub_q[k] = elem_q[MRS_N_AZ + k];
  }

  // Block exponent, normalized elements and energy
  const int b = dml_block_exponent(sub_i, sub_q, MRS_N_EL);
  int64_t x[MRS_N_EL], y[MRS_N_EL];
  for (int k = 0; k < MRS_N_EL; k++) {
    x[k] = dml_normalize(sub_i[k], b);
    y[k] = dml_normalize(sub_q[k], b);
  }
  const uint64_t e_norm = dml_energy_norm(sub_i, sub_q, MRS_N_EL, b);
  const uint64_t energy = static_cast<uint64_t>(
      (static_cast<unsigned __int128>(e_norm) * static_cast<uint64_t>(length) * kKsq) >> 23);

  // Sweep the 64 vectors
  uint64_t power[MRS_N_EL_STEER];
  for (int s = 0; s < MRS_N_EL_STEER; s++) {
    int64_t sum_i = 0, sum_q = 0;
    for (int k = 0; k < MRS_N_EL; k++) {
      int64_t a, bb;
      dml_rotate(x[k], y[k], dml_direction_word(direction, kPlanes, 1, s, k), a, bb);
      sum_i += a;
      sum_q += bb;
    }
    products[2 * s] = round_shift(sum_i, 5);
    products[2 * s + 1] = round_shift(sum_q, 5);
    power[s] = dml_power(products[2 * s], products[2 * s + 1]);
  }

  // Single-target fit and its residual test
  const DmlPeak peak = dml_peak(power, MRS_N_EL_STEER);
  const uint64_t r1 = energy > peak.p1 ? energy - peak.p1 : 0;
  const unsigned __int128 noise_term =
      dml_noise_term(cfg[MRS_CFG_DMLE_TAU_NOISE] & 0xFFFF, noise, b, ddm_exp);
  const bool rejected =
      !peak.edge_hit && dml_residual_high(r1, energy, cfg[MRS_CFG_DMLE_TAU1] & 0xFFFF, noise_term);

  // Pair costs in row, then offset order
  uint64_t c2 = 0;
  int best_a = -1, best_c = -1;
  for (int a = 0; a < MRS_N_EL_STEER; a++) {
    const int offsets = a < MRS_N_EL_STEER / 2 ? kOffsets : kOffsets - 1;
    for (int t = 0; t < offsets; t++) {
      const int c = (a + 1 + t) % MRS_N_EL_STEER;
      const uint32_t entry = kOffsets * a + t;
      const uint64_t cost = dml_pair_cost(products + 2 * a, products + 2 * c, pair[2 * entry],
                                          pair[2 * entry + 1] & 0x3FFFF, 13);
      if (best_a < 0 || cost > c2) {
        c2 = cost;
        best_a = a;
        best_c = c;
      }
    }
  }
  const int low = std::min(best_a, best_c), high = std::max(best_a, best_c);
  const bool two = rejected && dml_two_targets(r1, energy, c2, cfg[MRS_CFG_DMLE_TAU2] & 0xFFFF);

  scalars[0] = b;
  scalars[1] = static_cast<int64_t>(energy);
  scalars[2] = static_cast<int64_t>(peak.p1);
  scalars[3] = peak.index;
  scalars[4] = static_cast<int64_t>(r1);
  scalars[5] = noise_term > static_cast<unsigned __int128>(std::numeric_limits<int64_t>::max())
                   ? std::numeric_limits<int64_t>::max()
                   : static_cast<int64_t>(noise_term);
  scalars[6] = static_cast<int64_t>(c2);
  scalars[7] = low;
  scalars[8] = high;
  scalars[9] = rejected ? 1 : 0;
  scalars[10] = two ? 1 : 0;

  if (!enable || read_error) return 0;
  if (two) return mrs_dmle_pack(2, static_cast<uint32_t>(low), 0, static_cast<uint32_t>(high), 0);
  return mrs_dmle_pack(1, static_cast<uint32_t>(peak.index), peak.frac, 0, peak.edge_hit);
}
