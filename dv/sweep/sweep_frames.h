// Sweep frames and decoders

#ifndef SWEEP_FRAMES_H
#define SWEEP_FRAMES_H

#include <cstdint>
#include <string>
#include <vector>

#include "cbm_model.h"

namespace sweep {

constexpr int kLlrScale = 8;

// Counter-based generator, so a frame's noise depends only on its seed
class Random {
 public:
  explicit Random(uint64_t seed) : state_(seed) {}
  uint64_t next();
  double uniform();
  double normal();

 private:
  uint64_t state_;
  bool has_spare_ = false;
  double spare_ = 0.0;
};

uint64_t mix_seed(uint64_t seed, uint64_t a, uint64_t b, uint64_t c);

// One code with what the encoder, the float decoder and the cycle estimate need
struct Code {
  int a_len = 0;
  int al = 0;
  bool pbch = false;
  cbm::Code model;
  std::vector<int32_t> interleaver;
};

bool make_code(int a_len, int al, bool pbch, Code &code);

// Unmasked CRC24C remainder of a padded payload, leading ones for DCI
uint32_t crc_remainder(const std::vector<uint8_t> &payload, bool pbch);

// Rate-matched bits e of a payload, rnti ignored for PBCH
std::vector<uint8_t> encode(const Code &code, const std::vector<uint8_t> &payload, int rnti);

// QPSK over AWGN at unit symbol energy, LLRs positive for bit 0
std::vector<double> qpsk_llrs(const std::vector<uint8_t> &bits, double es_n0_db, Random &random);
std::vector<double> noise_llrs(int e, double es_n0_db, Random &random);
std::vector<int8_t> to_int8(const std::vector<double> &llrs);

// Floating-point d-domain LLRs, shortened positions at +infinity
std::vector<double> rate_recover_float(const Code &code, const std::vector<double> &llrs);

// Table family, 16 images back to back
struct Family {
  std::string name;
  bool three_bit = false;
  std::vector<uint8_t> images;
  uint16_t boundary[cbm::kNumBoundaries] = {};
};

bool load_family(const std::string &folder, const std::string &name, Family &family);
void set_termination(uint8_t *image, int code_class, int checkpoint, int value);
int termination(const uint8_t *image, int code_class, int checkpoint);

// Cycle estimate of the decoder from the node schedule
struct CycleEstimate {
  std::vector<int> end_leaf;
  std::vector<int> cumulative;
  int full = 0;
  int checkpoint[3] = {-1, -1, -1};
};

CycleEstimate estimate_cycles(const Code &code, int list_size);
int cycles_at(const CycleEstimate &estimate, int leaves);

}  // namespace sweep

#endif
