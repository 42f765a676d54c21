// Ingest conditioning model

#include <algorithm>
#include <cstdlib>

#include "mrs_model_int.h"

using namespace mrs;

namespace {

// Raised-cosine taper C[T][d - 1]
const int64_t kTaper[16][15] = {
    {},
    {32768},
    {16384, 49152},
    {9598, 32768, 55938},
    {6258, 22642, 42894, 59278},
    {4390, 16384, 32768, 49152, 61146},
    {3245, 12337, 25476, 40060, 53199, 62291},
    {2494, 9598, 20228, 32768, 45308, 55938, 63042},
    {1976, 7666, 16384, 27078, 38458, 49152, 57870, 63560},
    {1604, 6258, 13507, 22642, 32768, 42894, 52029, 59278, 63932},
    {1327, 5202, 11310, 19156, 28105, 37431, 46380, 54226, 60334, 64209},
    {1117, 4390, 9598, 16384, 24287, 32768, 41249, 49152, 55938, 61146, 64419},
    {952, 3753, 8241, 14154, 21148, 28818, 36718, 44388, 51382, 57295, 61783, 64584},
    {822, 3245, 7149, 12337, 18550, 25476, 32768, 40060, 46986, 53199, 58387, 62291, 64714},
    {716, 2833, 6258, 10842, 16384, 22642, 29343, 36193, 42894, 49152, 54694, 59278, 62703, 64820},
    {630, 2494, 5522, 9598, 14563, 20228, 26375, 32768, 39161, 45308, 50973, 55938, 60014, 63042, 64906},
};

}  // namespace

extern "C" void mrs_ingest_line(const uint32_t *cfg, const uint32_t *samples, int32_t *out,
                                uint32_t *info) {
  const int n_samp = static_cast<int>(cfg[MRS_CFG_N_SAMP] & 0x1FF);
  const int64_t recip = cfg[MRS_CFG_RECIP_NS] & 0xFFFF;
  const bool enable = cfg[MRS_CFG_INTF_CTRL] & 1;
  const int taper = static_cast<int>(field(cfg[MRS_CFG_INTF_CTRL], 11, 8));
  const uint64_t threshold = cfg[MRS_CFG_INTF_THRESHOLD];

  // Clip flag and line sums
  bool clip = false;
  int64_t sum_i = 0, sum_q = 0;
  for (int n = 0; n < n_samp; n++) {
    const int32_t i = sample_i(samples[n]), q = sample_q(samples[n]);
    clip |= i == -32768 || i == 32767 || q == -32768 || q == 32767;
    sum_i += i;
    sum_q += q;
  }

  // DC removal
  const int64_t mean_i = (sum_i * recip + (1 << 15)) >> 16;
  const int64_t mean_q = (sum_q * recip + (1 << 15)) >> 16;
  int64_t u_i[MRS_N_SAMP_MAX], u_q[MRS_N_SAMP_MAX];
  for (int n = 0; n < n_samp; n++) {
    u_i[n] = saturate(sample_i(samples[n]) - mean_i, kCondBits);
    u_q[n] = saturate(sample_q(samples[n]) - mean_q, kCondBits);
  }

  // Interference zeroing and taper
  uint32_t zeroed = 0;
  if (enable) {
    bool hit[MRS_N_SAMP_MAX];
    for (int n = 0; n < n_samp; n++) {
      const int64_t i = sample_i(samples[n]), q = sample_q(samples[n]);
      hit[n] = static_cast<uint64_t>(i * i + q * q) > threshold;
      zeroed += hit[n];
    }
    for (int n = 0; n < n_samp; n++) {
      if (hit[n]) {
        u_i[n] = u_q[n] = 0;
        continue;
      }
      int distance = 1 << 20;
      for (int z = 0; z < n_samp; z++)
        if (hit[z]) distance = std::min(distance, std::abs(n - z));
      if (distance >= 1 && distance <= taper) {
        const int64_t weight = kTaper[taper][distance - 1];
        u_i[n] = (u_i[n] * weight + (1 << 15)) >> 16;
        u_q[n] = (u_q[n] * weight + (1 << 15)) >> 16;
      }
    }
  }

  // Pass I and Q as separate 17-bit values
  for (int n = 0; n < n_samp; n++) {
    out[2 * n] = static_cast<int32_t>(u_i[n]);
    out[2 * n + 1] = static_cast<int32_t>(u_q[n]);
  }
  info[0] = clip ? 1 : 0;
  info[1] = zeroed;
}
