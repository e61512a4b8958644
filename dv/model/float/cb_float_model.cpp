// Floating-point CA-SCL decoder

#include "cb_float_model.h"

#include <algorithm>
#include <cmath>
#include <cstring>
#include <numeric>
#include <vector>

namespace {

constexpr int kMaxList = 8;
constexpr int kMaxLog2 = 10;
constexpr int kMaxK = 164;
constexpr int kCrcLength = 24;
constexpr uint32_t kCrcPoly = 0x1B2B117;  // CRC24C, x^24 included

double softplus(double x) {
  if (std::isinf(x)) {
    return x > 0 ? x : 0.0;
  }
  return std::max(x, 0.0) + std::log1p(std::exp(-std::fabs(x)));
}

double sign_of(double x) { return std::signbit(x) ? -1.0 : 1.0; }

// Exact f in its Jacobian-log form, which equals 2 atanh(tanh(a/2) tanh(b/2))
// without the overflow of atanh near 1.
double f_exact(double a, double b) {
  double sign = sign_of(a) * sign_of(b);
  double abs_a = std::fabs(a);
  double abs_b = std::fabs(b);
  double smaller = std::min(abs_a, abs_b);
  if (std::isinf(abs_a) || std::isinf(abs_b)) {
    return sign * smaller;
  }
  return sign * (smaller - std::log1p(std::exp(-(abs_a + abs_b))) +
                 std::log1p(std::exp(-std::fabs(abs_a - abs_b))));
}

double f_min_sum(double a, double b) {
  return sign_of(a) * sign_of(b) * std::min(std::fabs(a), std::fabs(b));
}

// Shortened positions carry +inf, and a wrong path can oppose two of them,
// so the undefined sum is read as an erasure.
double g_sum(double a, double b, uint8_t u) {
  double value = u ? b - a : b + a;
  return std::isnan(value) ? 0.0 : value;
}

struct Path {
  std::vector<double> alpha;
  std::vector<uint8_t> beta_left;
  std::vector<uint8_t> beta_right;
  std::vector<uint8_t> info;
  double metric = 0.0;
};

struct Candidate {
  int slot;
  uint8_t bit;
  double metric;
};

class ListDecoder {
 public:
  ListDecoder(const cb_float_code &code, const cb_float_options &options, const double *llrs)
      : code_(code), list_size_(options.list_size), min_sum_(options.min_sum != 0),
        n_(code.n_log2), length_(1 << code.n_log2), channel_(llrs) {
    for (auto &path : paths_) {
      path.alpha.assign(length_, 0.0);
      path.beta_left.assign(length_, 0);
      path.beta_right.assign(length_, 0);
      path.info.assign(code.k, 0);
    }
    active_.push_back(0);
    for (int slot = kMaxList - 1; slot >= 1; --slot) {
      free_.push_back(slot);
    }
  }

  void run() { decode_node(n_, 0); }

  std::vector<int> ranked_paths() const {
    std::vector<int> order = active_;
    std::stable_sort(order.begin(), order.end(), [this](int left, int right) {
      return paths_[left].metric < paths_[right].metric;
    });
    return order;
  }

  const Path &path(int slot) const { return paths_[slot]; }

 private:
  static int offset(int level) { return (1 << level) - 1; }

  const double *parent_llrs(const Path &path, int level) const {
    return level == n_ ? channel_ : path.alpha.data() + offset(level);
  }

  double penalty(double llr, uint8_t bit) const {
    if (min_sum_) {
      uint8_t hard = std::signbit(llr) && llr != 0.0 ? 1 : 0;
      return hard == bit ? 0.0 : std::fabs(llr);
    }
    return softplus(bit ? llr : -llr);
  }

  uint8_t *child_bits(Path &path, int level, int base) {
    bool right = ((base >> level) & 1) != 0;
    return (right ? path.beta_right.data() : path.beta_left.data()) + offset(level);
  }

  void decode_node(int level, int base) {
    if (level == 0) {
      decode_leaf(base);
      return;
    }
    int half = 1 << (level - 1);

    // Run f into the left child
    for (int slot : active_) {
      Path &path = paths_[slot];
      const double *parent = parent_llrs(path, level);
      double *child = path.alpha.data() + offset(level - 1);
      for (int i = 0; i < half; ++i) {
        child[i] = min_sum_ ? f_min_sum(parent[i], parent[i + half])
                            : f_exact(parent[i], parent[i + half]);
      }
    }
    decode_node(level - 1, base);

    // Run g into the right child
    for (int slot : active_) {
      Path &path = paths_[slot];
      const double *parent = parent_llrs(path, level);
      const uint8_t *left = path.beta_left.data() + offset(level - 1);
      double *child = path.alpha.data() + offset(level - 1);
      for (int i = 0; i < half; ++i) {
        child[i] = g_sum(parent[i], parent[i + half], left[i]);
      }
    }
    decode_node(level - 1, base + half);

    // Combine partial sums
    if (level == n_) {
      return;
    }
    for (int slot : active_) {
      Path &path = paths_[slot];
      const uint8_t *left = path.beta_left.data() + offset(level - 1);
      const uint8_t *right = path.beta_right.data() + offset(level - 1);
      uint8_t *out = child_bits(path, level, base);
      for (int i = 0; i < half; ++i) {
        out[i] = left[i] ^ right[i];
        out[i + half] = right[i];
      }
    }
  }

  void decode_leaf(int index) {
    if (code_.frozen[index]) {
      for (int slot : active_) {
        Path &path = paths_[slot];
        path.metric += penalty(leaf_llr(path), 0);
        *child_bits(path, 0, index) = 0;
      }
      return;
    }
    fork(index, info_count_++);
  }

  double leaf_llr(const Path &path) const { return n_ == 0 ? channel_[0] : path.alpha[0]; }

  void fork(int index, int info_index) {
    // Rank both extensions of every path, keeping 0 ahead of 1 on a tie
    std::vector<Candidate> candidates;
    for (int slot : active_) {
      const Path &path = paths_[slot];
      double llr = leaf_llr(path);
      candidates.push_back({slot, 0, path.metric + penalty(llr, 0)});
      candidates.push_back({slot, 1, path.metric + penalty(llr, 1)});
    }
    std::stable_sort(candidates.begin(), candidates.end(),
                     [](const Candidate &left, const Candidate &right) {
                       return left.metric < right.metric;
                     });
    size_t keep = std::min(candidates.size(), static_cast<size_t>(list_size_));
    candidates.resize(keep);

    // Free the paths with no survivor
    int children[kMaxList] = {0};
    for (const Candidate &candidate : candidates) {
      ++children[candidate.slot];
    }
    for (int slot : active_) {
      if (children[slot] == 0) {
        free_.push_back(slot);
      }
    }

    // Clone a path that keeps both extensions
    std::vector<int> next_active;
    bool parent_taken[kMaxList] = {false};
    for (Candidate &candidate : candidates) {
      int slot = candidate.slot;
      if (parent_taken[slot]) {
        int clone = free_.back();
        free_.pop_back();
        paths_[clone] = paths_[slot];
        slot = clone;
      }
      parent_taken[candidate.slot] = true;
      candidate.slot = slot;
      next_active.push_back(slot);
    }

    for (const Candidate &candidate : candidates) {
      Path &path = paths_[candidate.slot];
      path.metric = candidate.metric;
      path.info[info_index] = candidate.bit;
      *child_bits(path, 0, index) = candidate.bit;
    }
    active_ = next_active;
  }

  const cb_float_code &code_;
  int list_size_;
  bool min_sum_;
  int n_;
  int length_;
  const double *channel_;
  int info_count_ = 0;
  Path paths_[kMaxList];
  std::vector<int> active_;
  std::vector<int> free_;
};

uint32_t crc_remainder(const uint8_t *payload, int size, bool pbch) {
  uint32_t state = 0;
  auto shift_in = [&state](uint32_t bit) {
    state = (state << 1) | bit;
    if (state >> kCrcLength) {
      state ^= kCrcPoly;
    }
  };
  if (!pbch) {
    for (int i = 0; i < kCrcLength; ++i) {
      shift_in(1);
    }
  }
  for (int i = 0; i < size; ++i) {
    shift_in(payload[i] & 1u);
  }
  for (int i = 0; i < kCrcLength; ++i) {
    shift_in(0);
  }
  return state;
}

// Returns the matching RNTI index, 0 for a passing PBCH, or -1.
int check_crc(const uint8_t *bits, const cb_float_code &code, const uint16_t *rntis,
              int rnti_count) {
  uint32_t received = 0;
  for (int i = 0; i < kCrcLength; ++i) {
    received = (received << 1) | bits[code.padded_size + i];
  }
  uint32_t syndrome = received ^ crc_remainder(bits, code.padded_size, code.pbch != 0);
  if (code.pbch) {
    return syndrome == 0 ? 0 : -1;
  }
  if ((syndrome >> 16) != 0) {
    return -1;
  }
  for (int index = 0; index < rnti_count; ++index) {
    if ((syndrome & 0xFFFFu) == rntis[index]) {
      return index;
    }
  }
  return -1;
}

bool valid(const cb_float_code *code, const cb_float_options *options, const double *llrs,
           const uint16_t *rntis, int rnti_count, const cb_float_result *result) {
  if (!code || !options || !llrs || !result || !code->frozen || !code->interleaver) {
    return false;
  }
  if (code->n_log2 < 0 || code->n_log2 > kMaxLog2 || code->k < kCrcLength ||
      code->k > kMaxK || code->padded_size != code->k - kCrcLength) {
    return false;
  }
  if (options->list_size < 1 || options->list_size > kMaxList) {
    return false;
  }
  if (!code->pbch && (rnti_count < 1 || rnti_count > 8 || !rntis)) {
    return false;
  }
  int length = 1 << code->n_log2;
  int info = 0;
  for (int i = 0; i < length; ++i) {
    info += code->frozen[i] ? 0 : 1;
  }
  if (info != code->k) {
    return false;
  }
  std::vector<bool> seen(code->k, false);
  for (int i = 0; i < code->k; ++i) {
    int target = code->interleaver[i];
    if (target < 0 || target >= code->k || seen[target]) {
      return false;
    }
    seen[target] = true;
  }
  return true;
}

}  // namespace

extern "C" int cb_float_decode(const cb_float_code *code, const cb_float_options *options,
                               const double *llrs, const uint16_t *rntis, int rnti_count,
                               cb_float_result *result) {
  if (!valid(code, options, llrs, rntis, rnti_count, result)) {
    if (result) {
      result->status = CB_FLOAT_BAD_ARGUMENT;
    }
    return CB_FLOAT_BAD_ARGUMENT;
  }

  ListDecoder decoder(*code, *options, llrs);
  decoder.run();

  // Pick the best path that passes its CRC, else the best path
  std::memset(result->bits, 0, sizeof(result->bits));
  result->status = CB_FLOAT_FAIL;
  result->rnti_index = -1;
  std::vector<int> ranked = decoder.ranked_paths();
  uint8_t bits[kMaxK];
  for (size_t rank = 0; rank < ranked.size(); ++rank) {
    const Path &path = decoder.path(ranked[rank]);
    for (int k = 0; k < code->k; ++k) {
      bits[code->interleaver[k]] = path.info[k];
    }
    int match = check_crc(bits, *code, rntis, rnti_count);
    if (rank == 0 || match >= 0) {
      std::memcpy(result->bits, bits, code->k);
      result->metric = path.metric;
    }
    if (match >= 0) {
      result->status = CB_FLOAT_PASS;
      result->rnti_index = match;
      break;
    }
  }
  return result->status;
}
