// Doppler FFT, TDM phase correction and NCI model

#include <cmath>

#include "mrs_model_int.h"

using namespace mrs;

namespace {

struct Twiddles {
  int64_t cr[128];
  int64_t ci[128];
  int64_t sine[257];
  Twiddles() {
    for (int k = 0; k < 128; k++) {
      cr[k] = static_cast<int64_t>(std::floor(std::cos(2 * M_PI * k / 128) * 65536 + 0.5));
      ci[k] = static_cast<int64_t>(std::floor(-std::sin(2 * M_PI * k / 128) * 65536 + 0.5));
    }
    for (int k = 0; k <= 256; k++)
      sine[k] = static_cast<int64_t>(std::floor(std::sin(M_PI * k / 512) * 65536 + 0.5));
  }
};

const Twiddles &tables() {
  static const Twiddles instance;
  return instance;
}

int64_t clamp_count(int64_t value, int bits, bool &clamped) {
  const int64_t result = saturate(value, bits);
  if (result != value) clamped = true;
  return result;
}

uint32_t bit_reverse(uint32_t value, int bits) {
  uint32_t result = 0;
  for (int b = 0; b < bits; b++) result |= ((value >> b) & 1) << (bits - 1 - b);
  return result;
}

}  // namespace

namespace mrs {

// Rotation exp(-j 2 pi theta) for a 24-bit phase, 16 fraction bits
void phase_rotation(uint32_t theta, int64_t &er, int64_t &ei) {
  const int64_t *sine = tables().sine;
  const uint32_t quad = (theta >> 22) & 3;
  const int64_t alpha = theta & 0x3FFFFF;
  const int64_t k = (alpha + (1 << 13)) >> 14;
  const int64_t f = alpha - (k << 14);
  const int64_t beta = round_shift(f * 51472, 19);
  const int64_t sn = sine[k] + round_shift(beta * sine[256 - k], 18);
  const int64_t cs = sine[256 - k] - round_shift(beta * sine[k], 18);
  int64_t cosine, sin_value;
  switch (quad) {
    case 0: cosine = cs; sin_value = sn; break;
    case 1: cosine = -sn; sin_value = cs; break;
    case 2: cosine = -cs; sin_value = -sn; break;
    default: cosine = sn; sin_value = -cs; break;
  }
  er = cosine;
  ei = -sin_value;
}

}  // namespace mrs

extern "C" uint32_t mrs_doppler_fft(const uint32_t *cfg, const uint32_t *window,
                                    uint32_t phase_step, const uint32_t *in, uint32_t *out) {
  const Twiddles &tw = tables();
  const uint32_t n_loop = cfg[MRS_CFG_N_LOOP] & 0xFF;
  const uint32_t shift = cfg[MRS_CFG_DOPPLER_SHIFT] & 0x7F;
  int64_t re[128], im[128];
  bool clamped = false;

  // Window, 4 fraction bits
  for (uint32_t l = 0; l < 128; l++) {
    const int64_t w = window[l] & 0xFFFF;
    const int64_t x_i = l < n_loop ? sample_i(in[l]) : 0;
    const int64_t x_q = l < n_loop ? sample_q(in[l]) : 0;
    re[l] = round_shift(x_i * w, 12);
    im[l] = round_shift(x_q * w, 12);
  }

  // Radix-2^2 decimation in frequency
  for (int s = 0; s < 7; s++) {
    const int h = 64 >> s;
    for (int base = 0; base < 128; base += 2 * h) {
      for (int i = 0; i < h; i++) {
        const int p = base + i, q = base + i + h;
        int64_t ur = re[p] + re[q], ui = im[p] + im[q];
        int64_t vr = re[p] - re[q], vi = im[p] - im[q];
        if ((shift >> s) & 1) {
          ur = round_shift(ur, 1);
          ui = round_shift(ui, 1);
          vr = round_shift(vr, 1);
          vi = round_shift(vi, 1);
        }
        if ((s == 0 || s == 2 || s == 4) && i >= h / 2) {
          const int64_t t = vr;
          vr = vi;
          vi = -t;
        }
        re[p] = clamp_count(ur, 20, clamped);
        im[p] = clamp_count(ui, 20, clamped);
        re[q] = clamp_count(vr, 20, clamped);
        im[q] = clamp_count(vi, 20, clamped);
      }
    }
    if (s == 1 || s == 3 || s == 5) {
      const int g = 128 >> (s - 1);
      for (int n = 0; n < 128; n++) {
        const int c = n % g;
        const int b = c / (g / 2);
        const int r1 = (c % (g / 2)) / (g / 4);
        const int r2 = c % (g / 4);
        const int k = (r2 * (b + 2 * r1) * (128 / g)) % 128;
        const int64_t ar = re[n], ai = im[n];
        re[n] = clamp_count(round_shift(ar * tw.cr[k] - ai * tw.ci[k], 16), 20, clamped);
        im[n] = clamp_count(round_shift(ar * tw.ci[k] + ai * tw.cr[k], 16), 20, clamped);
      }
    }
  }

  // Phase correction and rounding to the cube
  for (uint32_t n = 0; n < 128; n++) {
    const uint32_t d = bit_reverse(n, 7);
    const int64_t d_signed = d < 64 ? d : static_cast<int64_t>(d) - 128;
    const uint32_t theta =
        static_cast<uint32_t>(d_signed * static_cast<int64_t>(phase_step & 0xFFFFFF)) & 0xFFFFFF;
    int64_t er, ei;
    phase_rotation(theta, er, ei);
    const int64_t yr = clamp_count(round_shift(re[n] * er - im[n] * ei, 20), 16, clamped);
    const int64_t yi = clamp_count(round_shift(re[n] * ei + im[n] * er, 20), 16, clamped);
    out[d] = sample_pack(static_cast<int32_t>(yr), static_cast<int32_t>(yi));
  }
  return clamped ? 1 : 0;
}

extern "C" uint32_t mrs_nci_cell(const uint32_t *samples, uint32_t count) {
  uint64_t power = 0;
  for (uint32_t v = 0; v < count; v++) {
    const int64_t i = sample_i(samples[v]), q = sample_q(samples[v]);
    power += static_cast<uint64_t>(i * i + q * q);
  }
  return mrs_nci_encode(power);
}
