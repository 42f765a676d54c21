// Snapshot calibration and coarse beamformer model

#include <algorithm>
#include <cmath>

#include "mrs_model_int.h"

using namespace mrs;

extern "C" void mrs_snap_calibrate(const uint32_t *channel_map, const uint32_t *calibration,
                                   const uint32_t *snapshot, int32_t *elem_i, int32_t *elem_q) {
  for (int m = 0; m < MRS_N_ELEM; m++) {
    const uint32_t v = channel_map[m] & 0xFF;
    if (v >= MRS_N_CH) {
      elem_i[m] = elem_q[m] = 0;
      continue;
    }
    const int64_t x_i = sample_i(snapshot[v]), x_q = sample_q(snapshot[v]);
    const int64_t c_i = sample_i(calibration[v]), c_q = sample_q(calibration[v]);
    elem_i[m] = static_cast<int32_t>(saturate(round_shift(x_i * c_i - x_q * c_q, 12), 20));
    elem_q[m] = static_cast<int32_t>(saturate(round_shift(x_i * c_q + x_q * c_i, 12), 20));
  }
}

namespace {

int bit_length(uint64_t value) { return value ? leading_one(value) + 1 : 0; }

// Block exponent of a group of I and Q parts, and the parts scaled to 16 bits
int block_scale(const int32_t *re, const int32_t *im, int count, int64_t *out_re, int64_t *out_im) {
  uint64_t bits = 0;
  for (int m = 0; m < count; m++) {
    bits |= re[m] >= 0 ? uint64_t(re[m]) : uint64_t(-int64_t(re[m]) - 1);
    bits |= im[m] >= 0 ? uint64_t(im[m]) : uint64_t(-int64_t(im[m]) - 1);
  }
  const int e = bit_length(bits) - 15;
  for (int m = 0; m < count; m++) {
    if (e <= 0) {
      out_re[m] = int64_t(re[m]) * (int64_t(1) << -e);
      out_im[m] = int64_t(im[m]) * (int64_t(1) << -e);
    } else {
      out_re[m] = int64_t(re[m]) >> e;
      out_im[m] = int64_t(im[m]) >> e;
    }
  }
  return e;
}

// Radix-2 decimation in frequency with halving, output in beam order
void beam_fft(int n, int64_t *re, int64_t *im, uint64_t *power) {
  static int64_t w_re[32], w_im[32];
  static bool ready = false;
  if (!ready) {
    for (int t = 0; t < 32; t++) {
      w_re[t] = std::lround(16384 * std::cos(2 * M_PI * t / 64));
      w_im[t] = std::lround(-16384 * std::sin(2 * M_PI * t / 64));
    }
    ready = true;
  }
  int stages = 0;
  while ((1 << stages) < n) stages++;
  for (int s = 0; s < stages; s++) {
    const int span = n >> (s + 1);
    for (int b = 0; b < n; b += 2 * span) {
      for (int j = 0; j < span; j++) {
        const int p = b + j, q = b + j + span;
        const int t = j * (1 << s) * 64 / n;
        const int64_t sr = (re[p] + re[q] + 1) >> 1, si = (im[p] + im[q] + 1) >> 1;
        const int64_t dr = (re[p] - re[q] + 1) >> 1, di = (im[p] - im[q] + 1) >> 1;
        re[p] = sr;
        im[p] = si;
        re[q] = (dr * w_re[t] - di * w_im[t] + 8192) >> 14;
        im[q] = (dr * w_im[t] + di * w_re[t] + 8192) >> 14;
      }
    }
  }
  for (int k = 0; k < n; k++) {
    int rev = 0;
    for (int b = 0; b < stages; b++) rev |= ((k >> b) & 1) << (stages - 1 - b);
    power[k] = static_cast<uint64_t>(re[rev] * re[rev] + im[rev] * im[rev]);
  }
}

int lowest_max(const uint64_t *power, int n) {
  int best = 0;
  for (int k = 1; k < n; k++)
    if (power[k] > power[best]) best = k;
  return best;
}

}  // namespace

extern "C" uint64_t mrs_bf(const uint32_t *cfg, const int32_t *elem_i, const int32_t *elem_q,
                           uint32_t noise) {
  return mrs_bf_ddm(cfg, elem_i, elem_q, noise, 0);
}

extern "C" uint64_t mrs_bf_ddm(const uint32_t *cfg, const int32_t *elem_i, const int32_t *elem_q,
                               uint32_t noise, int32_t ddm_exp) {
  (void)cfg;
  int64_t az_re[64], az_im[64], el_re[8], el_im[8];
  uint64_t az_power[64], el_power[8];
  const int az_exp = block_scale(elem_i, elem_q, 64, az_re, az_im);
  block_scale(elem_i + 64, elem_q + 64, 8, el_re, el_im);
  beam_fft(64, az_re, az_im, az_power);
  beam_fft(8, el_re, el_im, el_power);

  // Azimuth peak
  const int az_beam = lowest_max(az_power, 64);
  const uint64_t p_az = az_power[az_beam];

  // Elevation peak and parabolic refinement
  const int k0 = lowest_max(el_power, 8);
  const int km = (k0 + 7) % 8, kp = (k0 + 1) % 8;
  const int r = std::max(0, bit_length(el_power[k0]) - 15);
  const int64_t p0 = int64_t(el_power[k0] >> r), pm = int64_t(el_power[km] >> r),
                pp = int64_t(el_power[kp] >> r);
  const int64_t big_d = 2 * p0 - pm - pp, small_d = pp - pm;
  int32_t el_frac = 0;
  if (big_d != 0) {
    const int64_t q = (256 * std::llabs(small_d) + big_d) / (2 * big_d);
    el_frac = static_cast<int32_t>(std::clamp<int64_t>(small_d >= 0 ? q : -q, -128, 127));
  }

  // SNR of the azimuth peak over the CFAR noise
  int32_t beam_snr = 0;
  if (p_az != 0) {
    beam_snr = static_cast<int32_t>(log2_entry(p_az)) + 32 * (az_exp + ddm_exp) + 128 -
               static_cast<int32_t>(log2_entry(mrs_nci_decode(noise & 0xFFFF)));
    beam_snr = std::clamp(beam_snr, 0, 511);
  }
  return mrs_bf_pack(az_beam, k0, el_frac, beam_snr);
}
