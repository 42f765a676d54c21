// Velocity disambiguation model

#include <algorithm>
#include <cstdlib>

#include "mrs_model_int.h"

using namespace mrs;

extern "C" void mrs_vel_dilate(const uint16_t *map, int n_range, uint16_t *kept) {
  const int nd = MRS_N_DOPPLER;
  for (int r = 0; r < n_range; r++) {
    for (int d = 0; d < nd; d++) {
      uint16_t best = 0;
      for (int r2 = std::max(r - 1, 0); r2 <= std::min(r + 1, n_range - 1); r2++)
        for (int e = -1; e <= 1; e++) best = std::max(best, map[r2 * nd + (d + e + nd) % nd]);
      kept[r * nd + d] = best;
    }
  }
}

extern "C" uint32_t mrs_vel_test(const uint16_t *kept, int kept_rows, int usable, int k_max,
                                 uint32_t rho, uint32_t mu, uint32_t cand, uint32_t gain,
                                 uint32_t weak, int range, int doppler, uint32_t noise,
                                 uint32_t entry) {
  if (!usable) return 0;
  const int64_t d_s = doppler < 64 ? doppler : doppler - 128;
  const int64_t rho_value = rho & 0xFFFF;
  const int64_t mu_value = static_cast<int16_t>(mu & 0xFFFF);
  const int64_t gain_value = static_cast<int16_t>(gain & 0xFFFF);
  const int64_t limit = int64_t(noise & 0xFFFF) + int64_t(cand & 0xFFFF);

  // Sweep the hypotheses, keeping the best and the rival score
  bool found = false;
  int best_k = 0;
  int64_t best_score = 0, rival_score = -1;
  for (int k = -k_max; k <= k_max; k++) {
    const int64_t big_d = d_s + 128 * k;
    const int64_t d_prev = round_shift(rho_value * big_d, 14) & 127;
    const int64_t r_prev = range - round_shift(mu_value * big_d, 16);
    const int64_t value = (r_prev >= 0 && r_prev < std::min(kept_rows, MRS_N_RANGE_MAX)) ? kept[r_prev * 128 + d_prev] : 0;
    if (value <= limit) continue;
    const int64_t score = std::llabs(value + gain_value - int64_t(entry & 0xFFFF));
    const bool better =
        !found || score < best_score ||
        (score == best_score &&
         (std::abs(k) < std::abs(best_k) || (std::abs(k) == std::abs(best_k) && k < best_k)));
    if (better) {
      if (found) rival_score = best_score;
      best_k = k;
      best_score = score;
      found = true;
    } else if (rival_score < 0 || score < rival_score) {
      rival_score = score;
    }
  }

  if (!found) return 0;
  if (rival_score >= 0 && rival_score - best_score <= int64_t(weak & 0xFFFF)) return 1u << 5;
  return (1u << 6) | (static_cast<uint32_t>(best_k) & 0x1F);
}

extern "C" void mrs_vel_rotate(int k, uint32_t phi, int16_t xi, int16_t xq, int16_t *yi,
                               int16_t *yq) {
  const uint32_t theta =
      static_cast<uint32_t>(int64_t(128) * k * int64_t(phi & 0xFFFFFF)) & 0xFFFFFF;
  int64_t er, ei;
  phase_rotation(theta, er, ei);
  *yi = static_cast<int16_t>(saturate(round_shift(int64_t(xi) * er - int64_t(xq) * ei, 16), 16));
  *yq = static_cast<int16_t>(saturate(round_shift(int64_t(xi) * ei + int64_t(xq) * er, 16), 16));
}

namespace mrs {

void vel_rotate_snapshot(int k, const uint32_t *phase_steps, uint32_t *snapshot) {
  for (int v = 0; v < MRS_N_CH; v++) {
    int16_t yi, yq;
    mrs_vel_rotate(k, phase_steps[v >> 4], static_cast<int16_t>(sample_i(snapshot[v])),
                   static_cast<int16_t>(sample_q(snapshot[v])), &yi, &yq);
    snapshot[v] = sample_pack(yi, yq);
  }
}

}  // namespace mrs
