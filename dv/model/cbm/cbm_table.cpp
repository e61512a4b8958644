// Table image parsing

#include "cbm_model.h"

namespace cbm {

namespace {

constexpr int kBeatBits = 128;
constexpr int kDepthBeats = 6;
constexpr int kFirstDepthBeat = 2;
constexpr int kTailBeat = 56;
constexpr int kMetricWidth = 6;
constexpr int kMetricBlockBits = 48;
constexpr int kThresholdBit = 432;
constexpr int kThresholdWidth = 16;
constexpr int kClassBits = 48;
constexpr int kCrcBytes = 1008;
constexpr int kStopBeat = 1;

unsigned field(const uint8_t *image, int bit, int width) {
  unsigned value = 0;
  for (int i = 0; i < width; i++) {
    int position = bit + i;
    value |= static_cast<unsigned>((image[position / 8] >> (position % 8)) & 1) << i;
  }
  return value;
}

}  // namespace

uint32_t crc32_ieee(const uint8_t *data, int length) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < length; i++) {
    crc ^= data[i];
    for (int b = 0; b < 8; b++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1)));
  }
  return crc ^ 0xFFFFFFFFu;
}

bool image_crc_ok(const uint8_t *image) {
  uint32_t stored = field(image, 63 * kBeatBits, 32);
  return stored == crc32_ieee(image, kCrcBytes);
}

void parse_image(const uint8_t *image, TableSet &set) {
  set = TableSet();
  set.mode3 = field(image, 0, 1) != 0;
  for (int t = 0; t < 7; t++) set.threshold[t] = field(image, 16 + 10 * t, 10);

  // Stop masks of beat 1, one 20-bit field a level
  for (int l = 0; l < kStopLevels; l++)
    set.stop[l] = field(image, kStopBeat * kBeatBits + kStopLevelBits * l, kStopBuckets);

  // Depth blocks, six beats each
  for (int d = 1; d <= kMaxDepth; d++) {
    int base = (kFirstDepthBeat + kDepthBeats * (d - 1)) * kBeatBits;
    for (int a = 0; a < 8; a++) {
      for (int b = 0; b < 8; b++) {
        set.f[d][a][b] = field(image, base + 3 * (8 * a + b), 3);
        for (int agree = 0; agree < 2; agree++)
          set.g[d][agree][a][b] = field(image, base + 192 + 4 * (64 * agree + 8 * a + b), 4);
      }
    }
  }

  // Full-index lookups
  for (int d = 1; d <= kMaxDepth; d++) {
    for (int a = 0; a < 16; a++) {
      for (int b = 0; b < 16; b++) {
        int sign_a = a >> 3, sign_b = b >> 3;
        set.f_index[d][a << 4 | b] =
            static_cast<uint8_t>((sign_a ^ sign_b) << 3 | set.f[d][a & 7][b & 7]);
        for (int bit = 0; bit < 2; bit++) {
          int agree = (sign_a ^ bit) == sign_b ? 1 : 0;
          int entry = set.g[d][agree][a & 7][b & 7];
          set.g_index[d][bit][a << 4 | b] =
              static_cast<uint8_t>((sign_b ^ (entry >> 3)) << 3 | (entry & 7));
        }
      }
    }
  }

  // Tail block: metric tables, then thresholds by class
  int tail = kTailBeat * kBeatBits;
  for (int d = 1; d <= kMaxDepth; d++)
    for (int m = 0; m < 8; m++)
      set.metric[d][m] =
          field(image, tail + kMetricBlockBits * (d - 1) + kMetricWidth * m, kMetricWidth);
  for (int c = 0; c < kNumClasses; c++)
    for (int k = 0; k < kNumCheckpoints; k++)
      set.term[c][k] = field(image, tail + kThresholdBit + kClassBits * c + kThresholdWidth * k,
                             kThresholdWidth);
}

int stop_level(int al, bool pbch) {
  if (pbch) return kStopLevelPbch;
  int level = 0;
  while ((1 << level) < al) level++;
  return level;
}

int stop_bucket(int k) { return (k - kStopMinK) / kStopBucketStep; }

bool stop_bit(const TableSet &set, const Code &code, int al) {
  int level = stop_level(al, code.pbch);
  int bucket = stop_bucket(code.k);
  if (level >= kStopLevels || bucket < 0 || bucket >= kStopBuckets) return false;
  return (set.stop[level] >> bucket) & 1;
}

}  // namespace cbm
