// Injected-tone self-test model

#include "mrs_model_int.h"

using namespace mrs;

namespace mrs {

void tone_sample(uint32_t theta, int32_t vi, int32_t vq, int32_t &ti, int32_t &tq) {
  int64_t er, ei;
  phase_rotation(theta & 0xFFFFFF, er, ei);
  const int64_t cosine = er, sine = -ei;
  ti = static_cast<int32_t>(saturate(round_shift(vi * cosine - vq * sine, 16), 16));
  tq = static_cast<int32_t>(saturate(round_shift(vi * sine + vq * cosine, 16), 16));
}

void ToneNoise::beat(uint32_t bits, int32_t *noise) {
  for (int j = 0; j < 4; j++) {
    uint32_t word = 0;
    for (int i = 0; i < 16; i++) {
      const uint32_t bit = ((state >> 31) ^ (state >> 21) ^ (state >> 1) ^ state) & 1;
      state = (state << 1) | bit;
      word |= bit << i;
    }
    noise[j] = bits ? static_cast<int32_t>(sign_extend(word, static_cast<int>(bits))) : 0;
  }
}

uint32_t crc32_update(uint32_t crc, const uint8_t *data, uint64_t bytes) {
  static uint32_t table[256];
  static bool ready = false;
  if (!ready) {
    for (uint32_t n = 0; n < 256; n++) {
      uint32_t c = n;
      for (int k = 0; k < 8; k++) c = (c & 1) ? 0xEDB88320u ^ (c >> 1) : c >> 1;
      table[n] = c;
    }
    ready = true;
  }
  uint32_t c = ~crc;
  for (uint64_t k = 0; k < bytes; k++) c = table[(c ^ data[k]) & 0xFF] ^ (c >> 8);
  return ~c;
}

}  // namespace mrs

extern "C" {

void mrs_tone_samples(uint32_t alpha, uint32_t beta, uint32_t chirp, int16_t vi, int16_t vq,
                      uint32_t first_sample, uint32_t count, int16_t *ti, int16_t *tq) {
  const uint64_t a = alpha & 0xFFFFFF, b = beta & 0xFFFFFF;
  for (uint32_t k = 0; k < count; k++) {
    const uint64_t n = first_sample + k;
    const uint32_t theta = static_cast<uint32_t>((a * n + b * chirp) & 0xFFFFFF);
    int32_t i, q;
    tone_sample(theta, vi, vq, i, q);
    ti[k] = static_cast<int16_t>(i);
    tq[k] = static_cast<int16_t>(q);
  }
}

void mrs_tone_noise(uint32_t seed, uint32_t bits, uint32_t beats, int16_t *noise) {
  ToneNoise generator{seed};
  for (uint32_t k = 0; k < beats; k++) {
    int32_t values[4];
    generator.beat(bits > 16 ? 16 : bits, values);
    for (int j = 0; j < 4; j++) noise[4 * k + j] = static_cast<int16_t>(values[j]);
  }
}

uint32_t mrs_crc32(uint32_t crc, const uint8_t *data, uint64_t bytes) {
  return crc32_update(crc, data, bytes);
}

int mrs_tone_cell_match(const uint32_t *record, uint32_t check_cell, uint32_t check_angle) {
  const uint32_t range = record[1] & 0xFF;
  const uint32_t doppler = (record[1] >> 8) & 0x7F;
  const uint32_t flags = (record[1] >> 24) & 0xFF;
  const int32_t az_index = static_cast<int32_t>(record[2] & 0xFF);
  const uint32_t beam_snr = (record[3] >> 16) & 0x1FF;
  const int32_t az = static_cast<int32_t>(field(check_angle, 7, 0));
  const int32_t tolerance = static_cast<int32_t>(field(check_angle, 15, 8));
  const uint32_t snr = field(check_angle, 24, 16);
  if (range != field(check_cell, 7, 0) || doppler != field(check_cell, 14, 8)) return 0;
  if (flags & ((1u << 1) | (1u << 6))) return 0;
  if (beam_snr < snr) return 0;
  const int32_t distance = az_index > az ? az_index - az : az - az_index;
  return distance <= tolerance ? 1 : 0;
}

}  // extern "C"
