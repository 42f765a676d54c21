// CFAR and detection list model

#include <algorithm>
#include <vector>

#include "mrs_model_int.h"

using namespace mrs;

extern "C" uint32_t mrs_nci_encode(uint64_t power) {
  if (power < 2048) return static_cast<uint32_t>(power);
  if (power >> 42) return 0xFFFF;
  const int k = leading_one(power);
  const uint32_t exponent = static_cast<uint32_t>(k - 10);
  const uint32_t mantissa = static_cast<uint32_t>(power >> (k - 11)) & 0x7FF;
  return (exponent << 11) | mantissa;
}

extern "C" uint64_t mrs_nci_decode(uint32_t entry) {
  const uint32_t exponent = (entry >> 11) & 0x1F;
  const uint64_t mantissa = entry & 0x7FF;
  return exponent == 0 ? mantissa : (2048 + mantissa) << (exponent - 1);
}

namespace mrs {

// Log2 of a decoded value, 4 fraction bits
uint32_t log2_entry(uint64_t value) {
  static const uint8_t kTable[32] = {0, 1,  1,  2,  3,  3,  4,  5,  5,  6,  6,
                                     7, 7,  8,  8,  9,  9,  10, 10, 11, 11, 12,
                                     12, 13, 13, 13, 14, 14, 15, 15, 15, 16};
  if (value == 0) return 0;
  const int p = leading_one(value);
  const uint32_t f = p >= 5 ? static_cast<uint32_t>(value >> (p - 5)) & 31
                            : static_cast<uint32_t>(value << (5 - p)) & 31;
  return 16 * static_cast<uint32_t>(p) + kTable[f];
}

}  // namespace mrs

namespace {

uint32_t clamp_training(uint32_t count) {
  if (count == 0) return 1;
  return count > 8 ? 8 : count;
}

}  // namespace

namespace mrs {

uint32_t cfar_scan(const uint32_t *cfg, const uint16_t *map, uint64_t *list, uint32_t *total_out,
                   uint32_t *drops_out, int probe, bool *probe_detected) {
  const uint32_t ctrl = cfg[MRS_CFG_CFAR_CTRL];
  const bool os_mode = ctrl & 1;
  const int guard_range = static_cast<int>(field(ctrl, 5, 4));
  const int guard_doppler = static_cast<int>(field(ctrl, 9, 8));
  const int train_range = static_cast<int>(clamp_training(field(ctrl, 15, 12)));
  const int train_doppler = static_cast<int>(clamp_training(field(ctrl, 19, 16)));
  const uint32_t rank = field(ctrl, 28, 24);
  const uint64_t scale = cfg[MRS_CFG_CFAR_SCALE] & 0xFFFF;
  const int n_range = static_cast<int>(cfg[MRS_CFG_N_RANGE] & 0x1FF);
  const int nd = MRS_N_DOPPLER;

  struct Detection {
    uint64_t packed;
    uint32_t key;
  };
  std::vector<Detection> found;
  std::vector<uint16_t> training;
  training.reserve(32);

  // Scan the map range-major
  for (int r = 0; r < n_range; r++) {
    for (int d = 0; d < nd; d++) {
      const uint16_t cell = map[r * nd + d];

      // Gather the cross-shaped training window
      training.clear();
      for (int j = guard_doppler + 1; j <= guard_doppler + train_doppler; j++) {
        training.push_back(map[r * nd + (d + j) % nd]);
        training.push_back(map[r * nd + ((d - j) % nd + nd) % nd]);
      }
      for (int j = guard_range + 1; j <= guard_range + train_range; j++) {
        if (r + j < n_range) training.push_back(map[(r + j) * nd + d]);
        if (r - j >= 0) training.push_back(map[(r - j) * nd + d]);
      }
      const uint64_t n = training.size();

      // Threshold and noise estimate
      bool pass;
      uint32_t noise;
      if (os_mode) {
        std::vector<uint16_t> sorted(training);
        std::sort(sorted.begin(), sorted.end());
        uint64_t k = std::min<uint64_t>(std::max<uint32_t>(rank, 1), n);
        noise = sorted[k - 1];
        pass = mrs_nci_decode(cell) * 256 > mrs_nci_decode(noise) * scale;
      } else {
        uint64_t sum = 0;
        for (uint16_t entry : training) sum += mrs_nci_decode(entry);
        pass = mrs_nci_decode(cell) * n * 256 > sum * scale;
        const uint64_t reciprocal = (2 * 65536 / n + 1) / 2;
        noise = mrs_nci_encode(sum * reciprocal / 65536);
      }

      // Local maximum against the 3 x 3 neighbourhood
      bool local_max = true;
      const int address = r * nd + d;
      for (int i = -1; i <= 1 && local_max; i++) {
        for (int j = -1; j <= 1; j++) {
          if (i == 0 && j == 0) continue;
          const int row = r + i;
          if (row < 0 || row >= n_range) continue;
          const int neighbour = row * nd + ((d + j) % nd + nd) % nd;
          const uint16_t value = map[neighbour];
          if (neighbour < address ? !(cell > value) : !(cell >= value)) {
            local_max = false;
            break;
          }
        }
      }
      if (!pass || !local_max) continue;
      if (address == probe && probe_detected) *probe_detected = true;

      // SNR and selection key
      int32_t snr = static_cast<int32_t>(log2_entry(mrs_nci_decode(cell))) -
                    static_cast<int32_t>(log2_entry(mrs_nci_decode(noise)));
      snr = std::clamp(snr, 0, 511);
      const uint32_t index = static_cast<uint32_t>(found.size());
      const uint32_t key = static_cast<uint32_t>(snr) * 32768u + (32767u - (index & 0x7FFF));
      found.push_back({mrs_det_pack(r, d, snr, noise), key});
    }
  }

  // Keep the 4,096 largest keys in scan order
  const uint32_t total = static_cast<uint32_t>(found.size());
  uint32_t drops = 0;
  uint32_t length = 0;
  if (total <= MRS_DET_MAX) {
    for (const Detection &det : found) list[length++] = det.packed;
  } else {
    std::vector<uint32_t> keys;
    for (const Detection &det : found) keys.push_back(det.key);
    std::nth_element(keys.begin(), keys.begin() + (MRS_DET_MAX - 1), keys.end(),
                     std::greater<uint32_t>());
    const uint32_t cut = keys[MRS_DET_MAX - 1];
    for (const Detection &det : found)
      if (det.key >= cut) list[length++] = det.packed;
    drops = total - MRS_DET_MAX;
  }
  *total_out = total;
  *drops_out = drops;
  return length;
}

}  // namespace mrs

extern "C" uint32_t mrs_cfar(const uint32_t *cfg, const uint16_t *map, uint64_t *list,
                             uint32_t *total_out, uint32_t *drops_out) {
  return cfar_scan(cfg, map, list, total_out, drops_out, -1, nullptr);
}
