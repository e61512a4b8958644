// Top-level testbench support: host memory, fills, frames, images and expected records

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "svdpi.h"

#include "../../model/cbm/cbm.h"
#include "../../../sw/cb_regs.h"

namespace {

constexpr int kLlrsPerUnit = 108;
constexpr int kBeatsPerUnit = 7;
constexpr int kBeatBytes = 16;

struct Frame {
  int pbch;
  int a_len;
  int level;
  int rnti;
  int snr_class;
  std::vector<uint8_t> payload;
  std::vector<int8_t> llr;
};

struct Fill {
  std::vector<int8_t> llr;
  int units = 0;
  int received_units = 0;
};

struct Job {
  cbm_job_t words;
  int fill = -1;
};

struct Snapshot {
  int set_valid = 0;
  uint16_t boundary[CBM_NUM_BOUNDARIES] = {};
  std::vector<uint8_t> images = std::vector<uint8_t>(CBM_NUM_SETS * CBM_IMAGE_BYTES, 0);
};

std::map<uint64_t, std::vector<uint8_t>> g_memory;
std::vector<Frame> g_frames;
std::vector<std::vector<uint8_t>> g_images;
std::map<int, Fill> g_fills;
std::vector<Job> g_jobs;
cbm_job_t g_staging;

// Table store state that the tests know of
std::vector<Snapshot> g_generations;
int g_staged_image[CBM_NUM_SETS];
uint16_t g_shadow[CBM_NUM_BOUNDARIES];

uint64_t g_rng = 1;

uint32_t next_random() {
  g_rng ^= g_rng << 13;
  g_rng ^= g_rng >> 7;
  g_rng ^= g_rng << 17;
  return static_cast<uint32_t>(g_rng >> 11);
}

void put_beat(svBitVecVal *out, const uint8_t *bytes) {
  for (int w = 0; w < 4; w++) {
    out[w] = static_cast<svBitVecVal>(bytes[4 * w]) |
             (static_cast<svBitVecVal>(bytes[4 * w + 1]) << 8) |
             (static_cast<svBitVecVal>(bytes[4 * w + 2]) << 16) |
             (static_cast<svBitVecVal>(bytes[4 * w + 3]) << 24);
  }
}

void get_beat(const svBitVecVal *in, uint8_t *bytes) {
  for (int w = 0; w < 4; w++)
    for (int b = 0; b < 4; b++) bytes[4 * w + b] = static_cast<uint8_t>(in[w] >> (8 * b));
}

Fill *find_fill(int id) {
  auto it = g_fills.find(id);
  return it == g_fills.end() ? nullptr : &it->second;
}

void reset_tables() {
  g_generations.assign(1, Snapshot());
  for (int s = 0; s < CBM_NUM_SETS; s++) g_staged_image[s] = -1;
  std::memset(g_shadow, 0, sizeof(g_shadow));
}

}  // namespace

extern "C" {

void tb_seed(int seed) { g_rng = 0x9E3779B97F4A7C15ull ^ static_cast<uint64_t>(seed); }

// Host memory, 16-byte beats

void tb_mem_clear() { g_memory.clear(); }

void tb_mem_write(long long addr, const svBitVecVal *data) {
  std::vector<uint8_t> &beat = g_memory[static_cast<uint64_t>(addr) >> 4];
  beat.resize(kBeatBytes);
  get_beat(data, beat.data());
}

void tb_mem_read(long long addr, svBitVecVal *data) {
  static const uint8_t empty[kBeatBytes] = {};
  auto it = g_memory.find(static_cast<uint64_t>(addr) >> 4);
  put_beat(data, it == g_memory.end() ? empty : it->second.data());
}

// Frames written by the frame script

int tb_frames_load(const char *path) {
  FILE *file = std::fopen(path, "r");
  if (!file) return -1;
  g_frames.clear();
  char kind[16];
  Frame frame;
  while (std::fscanf(file, "%15s", kind) == 1) {
    // Skip comment lines
    if (kind[0] == '#') {
      int c;
      while ((c = std::fgetc(file)) != '\n' && c != EOF) {
      }
      continue;
    }
    char bits[256];
    if (std::fscanf(file, "%d %d %x %d %255s", &frame.a_len, &frame.level, &frame.rnti,
                    &frame.snr_class, bits) != 5) {
      std::fclose(file);
      return -1;
    }
    frame.pbch = std::strcmp(kind, "pbch") == 0;
    frame.payload.clear();
    for (const char *c = bits; *c; c++) frame.payload.push_back(*c == '1');
    int e = kLlrsPerUnit * frame.level;
    frame.llr.assign(e, 0);
    for (int k = 0; k < e; k++) {
      int value;
      if (std::fscanf(file, "%d", &value) != 1) {
        std::fclose(file);
        return -1;
      }
      frame.llr[k] = static_cast<int8_t>(value);
    }
    g_frames.push_back(frame);
  }
  std::fclose(file);
  return static_cast<int>(g_frames.size());
}

// Index of the nth frame that fits, or -1
int tb_frame_find(int pbch, int a_len, int level, int snr_class, int nth) {
  for (size_t i = 0; i < g_frames.size(); i++) {
    const Frame &frame = g_frames[i];
    if (frame.pbch != pbch || frame.level != level || frame.snr_class != snr_class) continue;
    if (!pbch && frame.a_len != a_len) continue;
    if (nth-- == 0) return static_cast<int>(i);
  }
  return -1;
}

int tb_frame_count() { return static_cast<int>(g_frames.size()); }
int tb_frame_level(int index) { return g_frames.at(index).level; }
int tb_frame_a_len(int index) { return g_frames.at(index).a_len; }
int tb_frame_pbch(int index) { return g_frames.at(index).pbch; }
int tb_frame_rnti(int index) { return g_frames.at(index).rnti; }
int tb_frame_snr(int index) { return g_frames.at(index).snr_class; }

// Table images

int tb_image_load(const char *path) {
  FILE *file = std::fopen(path, "rb");
  if (!file) return -1;
  std::vector<uint8_t> image(CBM_IMAGE_BYTES);
  size_t got = std::fread(image.data(), 1, image.size(), file);
  std::fclose(file);
  if (got != image.size()) return -1;
  g_images.push_back(image);
  return static_cast<int>(g_images.size()) - 1;
}

// Copy of an image with one payload bit flipped, so that its CRC-32 fails
int tb_image_corrupt(int id, int bit) {
  std::vector<uint8_t> image = g_images.at(id);
  bit %= 1008 * 8;
  image[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
  g_images.push_back(image);
  return static_cast<int>(g_images.size()) - 1;
}

int tb_image_crc_ok(int id) { return cbm_image_check(g_images.at(id).data()); }

void tb_image_place(int id, long long addr) {
  const std::vector<uint8_t> &image = g_images.at(id);
  for (int beat = 0; beat < CBM_IMAGE_BYTES / kBeatBytes; beat++) {
    std::vector<uint8_t> &row = g_memory[(static_cast<uint64_t>(addr) >> 4) + beat];
    row.assign(image.begin() + kBeatBytes * beat, image.begin() + kBeatBytes * (beat + 1));
  }
}

// LLR fills

// Pattern: 0 zero, 1 uniform over -128..127, 2 saturated, 3 small magnitudes, 4 scaled noise
void tb_fill_new(int id, int units, int pattern, int scale) {
  Fill &fill = g_fills[id];
  fill.units = units;
  fill.received_units = units;
  fill.llr.assign(static_cast<size_t>(units) * kLlrsPerUnit, 0);
  for (int8_t &value : fill.llr) {
    uint32_t r = next_random();
    switch (pattern) {
      case 1:
        value = static_cast<int8_t>(r & 0xFF);
        break;
      case 2:
        value = (r & 1) ? 127 : ((r & 2) ? -128 : -127);
        break;
      case 3:
        value = static_cast<int8_t>(static_cast<int>(r % 17) - 8);
        break;
      case 4: {
        int sum = 0;
        for (int i = 0; i < 4; i++) sum += static_cast<int>((next_random() & 0xFF)) - 128;
        int scaled = sum * scale / 64;
        value = static_cast<int8_t>(scaled > 127 ? 127 : (scaled < -127 ? -127 : scaled));
        break;
      }
      default:
        value = 0;
        break;
    }
  }
}

// Place a frame at a unit, with its LLRs scaled by scale/16 and saturated
int tb_fill_frame(int id, int first_unit, int frame_index, int scale) {
  Fill *fill = find_fill(id);
  if (!fill || frame_index < 0 || frame_index >= static_cast<int>(g_frames.size())) return -1;
  const Frame &frame = g_frames[frame_index];
  if (first_unit + frame.level > fill->units) return -1;
  for (size_t k = 0; k < frame.llr.size(); k++) {
    int value = frame.llr[k] * scale / 16;
    value = value > 127 ? 127 : (value < -127 ? -127 : value);
    fill->llr[static_cast<size_t>(first_unit) * kLlrsPerUnit + k] = static_cast<int8_t>(value);
  }
  return 0;
}

void tb_fill_set_llr(int id, int index, int value) {
  Fill *fill = find_fill(id);
  if (fill && index >= 0 && index < static_cast<int>(fill->llr.size()))
    fill->llr[index] = static_cast<int8_t>(value);
}

// Beat of a unit, bytes past LLR 107 filled with noise that the block must ignore
void tb_fill_beat(int id, int unit, int beat, svBitVecVal *data) {
  uint8_t bytes[kBeatBytes];
  Fill *fill = find_fill(id);
  for (int i = 0; i < kBeatBytes; i++) {
    int index = 16 * beat + i;
    if (fill && unit < fill->units && index < kLlrsPerUnit)
      bytes[i] = static_cast<uint8_t>(fill->llr[static_cast<size_t>(unit) * kLlrsPerUnit + index]);
    else
      bytes[i] = static_cast<uint8_t>(next_random());
  }
  put_beat(data, bytes);
}

void tb_fill_received(int id, int units) {
  Fill *fill = find_fill(id);
  if (fill) fill->received_units = units;
}

void tb_fill_drop_all() { g_fills.clear(); }

// Staging window mirror and jobs

void tb_staging_clear() { std::memset(&g_staging, 0, sizeof(g_staging)); }

void tb_staging_write(int offset, int value) {
  uint32_t word = static_cast<uint32_t>(value);
  if (offset == 0x000)
    g_staging.header0 = word;
  else if (offset == 0x004)
    g_staging.header1 = word;
  else if (offset >= 0x010 && offset < 0x020)
    g_staging.size[(offset - 0x010) / 4] = word;
  else if (offset >= 0x020 && offset < 0x040)
    g_staging.rnti[(offset - 0x020) / 4] = word;
  else if (offset >= 0x400 && offset < 0x800)
    g_staging.cand[(offset - 0x400) / 4] = word;
  else if (offset >= 0x800 && offset < 0xC00)
    g_staging.codeword[(offset - 0x800) / 4] = word;
}

int tb_staging_pairs() {
  return (g_staging.header0 & CBM_JOB_UCI) ? cbm_uci_job_pairs(&g_staging)
                                           : cbm_job_pairs(&g_staging);
}

int tb_job_post(int fill) {
  Job job;
  job.words = g_staging;
  job.fill = fill;
  g_jobs.push_back(job);
  return static_cast<int>(g_jobs.size()) - 1;
}

int tb_job_pairs(int job) {
  const cbm_job_t &words = g_jobs.at(job).words;
  return (words.header0 & CBM_JOB_UCI) ? cbm_uci_job_pairs(&words) : cbm_job_pairs(&words);
}
int tb_job_tag(int job) { return g_jobs.at(job).words.header0 & 0xFFFF; }

// Table store model, one snapshot per generation

void tb_tbl_reset() { reset_tables(); }

void tb_tbl_stage(int set, int image) { g_staged_image[set & 0xF] = image; }

void tb_tbl_shadow(int boundary, int value) {
  if (boundary >= 1 && boundary <= CBM_NUM_BOUNDARIES)
    g_shadow[boundary - 1] = static_cast<uint16_t>(value & 0xFFF);
}

int tb_tbl_commit(int mask) {
  if (g_generations.empty()) reset_tables();
  Snapshot next = g_generations.back();
  for (int s = 0; s < CBM_NUM_SETS; s++) {
    if (!((mask >> s) & 1) || g_staged_image[s] < 0) continue;
    const std::vector<uint8_t> &image = g_images.at(g_staged_image[s]);
    std::memcpy(next.images.data() + s * CBM_IMAGE_BYTES, image.data(), CBM_IMAGE_BYTES);
    next.set_valid |= 1 << s;
    g_staged_image[s] = -1;
  }
  std::memcpy(next.boundary, g_shadow, sizeof(g_shadow));
  g_generations.push_back(next);
  return static_cast<int>(g_generations.size()) - 1;
}

int tb_tbl_boundary(int boundary) {
  if (g_generations.empty() || boundary < 1 || boundary > CBM_NUM_BOUNDARIES) return 0;
  return g_generations.back().boundary[boundary - 1];
}

int tb_tbl_generation() { return static_cast<int>(g_generations.size()) - 1; }
int tb_tbl_set_valid() { return g_generations.empty() ? 0 : g_generations.back().set_valid; }

// Expected record of one pair at a generation; returns its status, or -1
int tb_expect(int job_index, int pair, int generation, svBitVecVal *record) {
  uint8_t bytes[CBM_RECORD_BYTES];
  std::memset(record, 0, CBM_RECORD_BYTES);
  if (job_index < 0 || job_index >= static_cast<int>(g_jobs.size())) return -1;
  if (generation < 0 || generation >= static_cast<int>(g_generations.size())) return -1;
  const Job &job = g_jobs[job_index];
  const Fill *fill = find_fill(job.fill);
  if (!fill) return -1;
  const Snapshot &state = g_generations[generation];
  cbm_snapshot_t snapshot;
  snapshot.generation = generation;
  snapshot.set_valid = state.set_valid;
  std::memcpy(snapshot.boundary, state.boundary, sizeof(snapshot.boundary));
  snapshot.images = state.images.data();
  int status = cbm_pair_record(&job.words, pair, fill->llr.data(), fill->received_units,
                               &snapshot, bytes);
  if (status < 0) return -1;
  for (int w = 0; w < CBM_RECORD_BYTES / 4; w++)
    record[w] = static_cast<svBitVecVal>(bytes[4 * w]) |
                (static_cast<svBitVecVal>(bytes[4 * w + 1]) << 8) |
                (static_cast<svBitVecVal>(bytes[4 * w + 2]) << 16) |
                (static_cast<svBitVecVal>(bytes[4 * w + 3]) << 24);
  return status;
}

void tb_model_reset() {
  g_jobs.clear();
  g_fills.clear();
  tb_staging_clear();
  reset_tables();
}

}  // extern "C"

// Stop bits and set choice, worked out here from the interface specification

namespace {

constexpr int kStopBeat = 1;
constexpr int kCrcBytes = 1008;

uint32_t image_crc(const uint8_t *bytes, int count) {
  uint32_t crc = 0xFFFFFFFFu;
  for (int i = 0; i < count; i++) {
    crc ^= bytes[i];
    for (int bit = 0; bit < 8; bit++) crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
  }
  return crc ^ 0xFFFFFFFFu;
}

void image_seal(std::vector<uint8_t> &image) {
  uint32_t crc = image_crc(image.data(), kCrcBytes);
  for (int i = 0; i < 4; i++) image[kCrcBytes + i] = static_cast<uint8_t>(crc >> (8 * i));
}

int level_index(int level, int pbch) {
  if (pbch) return 5;
  switch (level) {
    case 1:
      return 0;
    case 2:
      return 1;
    case 4:
      return 2;
    case 8:
      return 3;
    case 16:
      return 4;
    default:
      return -1;
  }
}

// Set chosen from the mean magnitude, -128 read as -127
int choose_set(const int8_t *llr, int e, const uint16_t *boundary) {
  int64_t sum = 0;
  for (int k = 0; k < e; k++) sum += llr[k] < 0 ? (llr[k] == -128 ? 127 : -llr[k]) : llr[k];
  int set = 0;
  for (int b = 0; b < CBM_NUM_BOUNDARIES; b++)
    if (16 * sum >= static_cast<int64_t>(boundary[b]) * e) set++;
  return set;
}

}  // namespace

extern "C" {

int tb_image_copy(int id) {
  std::vector<uint8_t> image = g_images.at(id);
  g_images.push_back(image);
  return static_cast<int>(g_images.size()) - 1;
}

// Set or clear one bit of an image beat and write its CRC-32 again
void tb_image_set_bit(int id, int beat, int bit, int value) {
  std::vector<uint8_t> &image = g_images.at(id);
  uint8_t &byte = image.at(16 * beat + bit / 8);
  uint8_t mask = static_cast<uint8_t>(1u << (bit % 8));
  byte = value ? static_cast<uint8_t>(byte | mask) : static_cast<uint8_t>(byte & ~mask);
  image_seal(image);
}

int tb_image_bit(int id, int beat, int bit) {
  return (g_images.at(id).at(16 * beat + bit / 8) >> (bit % 8)) & 1;
}

// Set that a candidate of the fill chooses from the boundaries of the last commit
int tb_fill_set(int fill_id, int first_unit, int level) {
  const Fill *fill = find_fill(fill_id);
  if (!fill || g_generations.empty() || first_unit + level > fill->units) return -1;
  return choose_set(fill->llr.data() + static_cast<size_t>(first_unit) * kLlrsPerUnit,
                    kLlrsPerUnit * level, g_generations.back().boundary);
}

// 1 when a pair is stopped at a generation, -1 when the pair is unknown
int tb_pair_stopped(int job_index, int pair, int generation) {
  if (job_index < 0 || job_index >= static_cast<int>(g_jobs.size())) return -1;
  if (generation < 0 || generation >= static_cast<int>(g_generations.size())) return -1;
  const Job &job = g_jobs[job_index];
  const Fill *fill = find_fill(job.fill);
  if (!fill) return -1;

  // Find the candidate and size of the pair
  int count = job.words.header1 & 0x1FF;
  int number = 0;
  int cand = -1;
  int size = -1;
  for (int c = 0; c < count && c < 256 && cand < 0; c++) {
    int mask = (job.words.cand[c] >> 16) & 0xF;
    for (int s = 0; s < 4; s++) {
      if (!((mask >> s) & 1)) continue;
      if (number++ == pair) {
        cand = c;
        size = s;
        break;
      }
    }
  }
  if (cand < 0) return -1;

  // Invalid pairs and forced sets never stop
  uint32_t word = job.words.cand[cand];
  uint32_t size_word = job.words.size[size];
  int first_unit = word & 0xFF;
  int level = (word >> 8) & 0x1F;
  int a = size_word & 0xFF;
  int pbch = (size_word >> 8) & 1;
  int valid = (size_word >> 31) & 1;
  int force = (job.words.header1 >> 24) & 1;
  int l = level_index(level, pbch);
  int k = pbch ? 56 : (a < 12 ? 12 : a) + 24;
  int e = kLlrsPerUnit * level;
  if (!valid || l < 0 || (!pbch && (a == 0 || a > 140)) || (pbch && level != 8)) return 0;
  if (first_unit + level > fill->received_units || k > e || force) return 0;

  // Stop bit of the chosen set, if it is mapped
  const Snapshot &state = g_generations[generation];
  int set = choose_set(fill->llr.data() + static_cast<size_t>(first_unit) * kLlrsPerUnit, e,
                       state.boundary);
  if (!((state.set_valid >> set) & 1)) return 0;
  int bit = 20 * l + (k - 36) / 8;
  const uint8_t *image = state.images.data() + set * CBM_IMAGE_BYTES + 16 * kStopBeat;
  return (image[bit / 8] >> (bit % 8)) & 1;
}

// Identification word as the register header gives it
int tb_id_value() { return static_cast<int>(CB_ID_VALUE); }

// Identification word of the release with UCI jobs
int tb_id_value_uci() { return static_cast<int>(CB_ID_VALUE_UCI); }

// UCI codewords written by the UCI frame script
namespace {

struct UciFrame {
  int a;
  int e;
  int snr_class;
  std::vector<uint8_t> payload;
  std::vector<int8_t> llr;
};

std::vector<UciFrame> g_uci_frames;

const cbm_job_t *uci_job(int job_index) {
  if (job_index < 0 || job_index >= static_cast<int>(g_jobs.size())) return nullptr;
  const cbm_job_t &words = g_jobs[job_index].words;
  return (words.header0 & CBM_JOB_UCI) ? &words : nullptr;
}

}  // namespace

int tb_uci_frames_load(const char *path) {
  FILE *file = std::fopen(path, "r");
  if (!file) return -1;
  g_uci_frames.clear();
  char kind[16];
  while (std::fscanf(file, "%15s", kind) == 1) {
    // Skip comment lines
    if (kind[0] == '#') {
      int c;
      while ((c = std::fgetc(file)) != '\n' && c != EOF) {
      }
      continue;
    }
    UciFrame frame;
    std::vector<char> bits(2048);
    if (std::strcmp(kind, "uci") != 0 ||
        std::fscanf(file, "%d %d %d %2047s", &frame.a, &frame.e, &frame.snr_class,
                    bits.data()) != 4) {
      std::fclose(file);
      return -1;
    }
    for (const char *c = bits.data(); *c; c++) frame.payload.push_back(*c == '1');
    frame.llr.assign(frame.e, 0);
    for (int k = 0; k < frame.e; k++) {
      int value;
      if (std::fscanf(file, "%d", &value) != 1) {
        std::fclose(file);
        return -1;
      }
      frame.llr[k] = static_cast<int8_t>(value);
    }
    g_uci_frames.push_back(frame);
  }
  std::fclose(file);
  return static_cast<int>(g_uci_frames.size());
}

// Index of the nth codeword of A, E and SNR class, or -1
int tb_uci_frame_find(int a, int e, int snr_class, int nth) {
  for (size_t i = 0; i < g_uci_frames.size(); i++) {
    const UciFrame &frame = g_uci_frames[i];
    if (frame.a != a || frame.e != e || frame.snr_class != snr_class) continue;
    if (nth-- == 0) return static_cast<int>(i);
  }
  return -1;
}

int tb_uci_frame_count() { return static_cast<int>(g_uci_frames.size()); }

// Place a codeword from a unit on, its LLRs scaled by scale/16 and saturated
int tb_fill_uci(int id, int first_unit, int frame_index, int scale) {
  Fill *fill = find_fill(id);
  if (!fill || frame_index < 0 || frame_index >= static_cast<int>(g_uci_frames.size())) return -1;
  const UciFrame &frame = g_uci_frames[frame_index];
  size_t start = static_cast<size_t>(first_unit) * kLlrsPerUnit;
  if (start + frame.llr.size() > fill->llr.size()) return -1;
  for (size_t k = 0; k < frame.llr.size(); k++) {
    int value = frame.llr[k] * scale / 16;
    value = value > 127 ? 127 : (value < -127 ? -127 : value);
    fill->llr[start + k] = static_cast<int8_t>(value);
  }
  return 0;
}

// Scale a run of fill LLRs by scale/16
void tb_fill_scale(int id, int start, int count, int scale) {
  Fill *fill = find_fill(id);
  if (!fill) return;
  for (int k = start; k < start + count && k < static_cast<int>(fill->llr.size()); k++)
    if (k >= 0) fill->llr[k] = static_cast<int8_t>(fill->llr[k] * scale / 16);
}

// Codeword count of the staged job, or -1 for a downlink job
int tb_staging_codewords() {
  if (!(g_staging.header0 & CBM_JOB_UCI)) return -1;
  return static_cast<int>(g_staging.header1 & 0x1FF);
}

// Record slots of codeword c of a UCI job, or -1
int tb_uci_slots(int job_index, int codeword) {
  const cbm_job_t *job = uci_job(job_index);
  if (!job || codeword < 0 || codeword >= static_cast<int>(job->header1 & 0x1FF)) return -1;
  return cbm_uci_record_slots(static_cast<int>(job->codeword[2 * codeword + 1] & 0x7FF));
}

// Codeword word w (0 or 1) of codeword c of a UCI job as staged, or -1
int tb_uci_codeword_word(int job_index, int codeword, int word) {
  const cbm_job_t *job = uci_job(job_index);
  if (!job || codeword < 0 || codeword >= static_cast<int>(job->header1 & 0x1FF)) return -1;
  return static_cast<int>(job->codeword[2 * codeword + (word & 1)]);
}

// Complete units of the fill that a job binds, or -1
int tb_job_fill_units(int job_index) {
  if (job_index < 0 || job_index >= static_cast<int>(g_jobs.size())) return -1;
  const Fill *fill = find_fill(g_jobs[job_index].fill);
  return fill ? fill->received_units : -1;
}

// Segment count of codeword c, by the rule of the interface specification
int tb_uci_segment_count(int job_index, int codeword) {
  const cbm_job_t *job = uci_job(job_index);
  if (!job || codeword < 0 || codeword >= static_cast<int>(job->header1 & 0x1FF)) return -1;
  int a = static_cast<int>(job->codeword[2 * codeword + 1] & 0x7FF);
  int e = static_cast<int>((job->codeword[2 * codeword] >> 16) & 0x3FFF);
  return (a >= 1013 || (a >= 360 && e >= 1088)) ? 2 : 1;
}

// Expected record of codeword c with each segment's generation, and each segment decoded
// (0) or ended as aborted or skipped; returns the slot count, or -1
int tb_expect_uci(int job_index, int codeword, int generation0, int generation1, int ended0,
                  int ended1, svBitVecVal *record) {
  uint8_t bytes[CBM_UCI_RECORD_BYTES];
  std::memset(record, 0, CBM_UCI_RECORD_BYTES);
  const cbm_job_t *job = uci_job(job_index);
  if (!job) return -1;
  const Fill *fill = find_fill(g_jobs[job_index].fill);
  if (!fill) return -1;
  int generations[2] = {generation0, generation1};
  cbm_snapshot_t snapshot[2];
  for (int r = 0; r < 2; r++) {
    if (generations[r] < 0 || generations[r] >= static_cast<int>(g_generations.size()))
      return -1;
    const Snapshot &state = g_generations[generations[r]];
    snapshot[r].generation = generations[r];
    snapshot[r].set_valid = state.set_valid;
    std::memcpy(snapshot[r].boundary, state.boundary, sizeof(snapshot[r].boundary));
    snapshot[r].images = state.images.data();
  }
  int ended[2] = {ended0, ended1};
  int slots = cbm_uci_record(job, codeword, fill->llr.data(), fill->received_units, snapshot,
                             ended, bytes);
  if (slots < 0) return -1;
  for (int w = 0; w < CBM_UCI_RECORD_BYTES / 4; w++)
    record[w] = static_cast<svBitVecVal>(bytes[4 * w]) |
                (static_cast<svBitVecVal>(bytes[4 * w + 1]) << 8) |
                (static_cast<svBitVecVal>(bytes[4 * w + 2]) << 16) |
                (static_cast<svBitVecVal>(bytes[4 * w + 3]) << 24);
  return slots;
}

}  // extern "C"
