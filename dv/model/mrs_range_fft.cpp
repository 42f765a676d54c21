// Range FFT model

#include <cmath>

#include "mrs_model_int.h"

using namespace mrs;

namespace {

struct RangeTwiddles {
  int64_t c[256];
  int64_t s[256];
  RangeTwiddles() {
    for (int e = 0; e < 256; e++) {
      c[e] = std::lround(16384 * std::cos(2 * M_PI * e / 256));
      s[e] = std::lround(-16384 * std::sin(2 * M_PI * e / 256));
    }
  }
};

int64_t clamp_flag(int64_t value, int bits, bool &clamped) {
  const int64_t result = saturate(value, bits);
  if (result != value) clamped = true;
  return result;
}

}  // namespace

extern "C" uint32_t mrs_range_fft(const uint32_t *cfg, const uint32_t *window,
                                  const int32_t *line, uint32_t *out) {
  static const RangeTwiddles tw;
  const uint32_t n_samp = cfg[MRS_CFG_N_SAMP] & 0x1FF;
  const uint32_t n_range = cfg[MRS_CFG_N_RANGE] & 0x1FF;
  const uint32_t shift = cfg[MRS_CFG_RANGE_SHIFT] & 0xFF;
  int64_t re[256], im[256];
  bool clamped = false;

  // Window over the zero-padded line
  for (uint32_t n = 0; n < 256; n++) {
    const int64_t w = window[n] & 0xFFFF;
    const int64_t y_i = n < n_samp ? line[2 * n] : 0;
    const int64_t y_q = n < n_samp ? line[2 * n + 1] : 0;
    re[n] = (y_i * w + (1 << 11)) >> 12;
    im[n] = (y_q * w + (1 << 11)) >> 12;
  }

  auto scale = [&](int stage, int64_t value) {
    if ((shift >> stage) & 1) value = (value + 1) >> 1;
    return clamp_flag(value, 24, clamped);
  };

  // Radix-2^2 pairs
  for (int p = 0; p < 4; p++) {
    const int m = 256 >> (2 * p);
    for (int base = 0; base < 256; base += m) {
      for (int n = 0; n < m / 2; n++) {
        const int a = base + n, b = base + n + m / 2;
        const int64_t sr = re[a] + re[b], si = im[a] + im[b];
        const int64_t dr = re[a] - re[b], di = im[a] - im[b];
        re[a] = scale(2 * p, sr);
        im[a] = scale(2 * p, si);
        re[b] = scale(2 * p, dr);
        im[b] = scale(2 * p, di);
      }
      for (int h = 0; h < 2; h++) {
        const int start = base + h * m / 2;
        for (int n = 0; n < m / 4; n++) {
          const int a = start + n, b = start + n + m / 4;
          int64_t br = re[b], bi = im[b];
          if (h == 1) {
            const int64_t t = br;
            br = bi;
            bi = -t;
          }
          const int64_t sr = re[a] + br, si = im[a] + bi;
          const int64_t dr = re[a] - br, di = im[a] - bi;
          re[a] = scale(2 * p + 1, sr);
          im[a] = scale(2 * p + 1, si);
          re[b] = scale(2 * p + 1, dr);
          im[b] = scale(2 * p + 1, di);
        }
      }
      if (p < 3) {
        int log_m = 0;
        while ((1 << log_m) < m) log_m++;
        for (int q = 0; q < m; q++) {
          const int k1 = (q >> (log_m - 1)) & 1;
          const int k2 = (q >> (log_m - 2)) & 1;
          const int n3 = q % (m / 4);
          const int e = (1 << (2 * p)) * n3 * (k1 + 2 * k2);
          const int64_t ar = re[base + q], ai = im[base + q];
          re[base + q] = clamp_flag((ar * tw.c[e] - ai * tw.s[e] + (1 << 13)) >> 14, 24, clamped);
          im[base + q] = clamp_flag((ar * tw.s[e] + ai * tw.c[e] + (1 << 13)) >> 14, 24, clamped);
        }
      }
    }
  }

  // Kept bins back to 16 bits
  for (uint32_t k = 0; k < 256; k++) {
    uint32_t rev = 0;
    for (int b = 0; b < 8; b++) rev |= ((k >> b) & 1) << (7 - b);
    if (k < n_range) {
      const int64_t x_i = clamp_flag((re[rev] + 8) >> 4, 16, clamped);
      const int64_t x_q = clamp_flag((im[rev] + 8) >> 4, 16, clamped);
      out[k] = sample_pack(static_cast<int32_t>(x_i), static_cast<int32_t>(x_q));
    } else {
      out[k] = 0;
    }
  }
  return clamped ? 1 : 0;
}
