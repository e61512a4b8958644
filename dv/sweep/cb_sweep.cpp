// Accuracy, noise-only and calibration sweeps

#include <algorithm>
#include <atomic>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <fstream>
#include <functional>
#include <map>
#include <mutex>
#include <sstream>
#include <string>
#include <thread>
#include <vector>

#include "cb_float_model.h"
#include "cbm.h"
#include "sweep_frames.h"

namespace {

constexpr double kBlerTarget = 0.01;
constexpr double kGapTarget4 = 0.3;
constexpr double kGapTarget3 = 0.7;
constexpr double kShareTarget = 0.40;
constexpr double kFalseAlarmRatio = 1.5;
constexpr int kDisabled = 0xFFFF;
constexpr uint16_t kRntiList[8] = {0x4601, 0x1234, 0xFFFF, 0x0001, 0xBEEF, 0x5A5A, 0x00C3, 0x8000};

// One code with its own SNR points
struct Point {
  int al;
  int a_len;
  std::vector<double> snr;
};

struct Options {
  std::string command;
  std::string images = "tables/images";
  std::string family = "ib";
  std::vector<int> modes = {4, 3};
  std::vector<int> levels = {8};
  std::vector<int> sizes = {12};
  std::vector<double> snr;
  long frames = 1000;
  uint64_t seed = 1;
  int threads = 0;
  int list_size = 8;
  int rnti_count = 4;
  bool use_float = false;
  bool noise_only = false;
  double margin = 1.0;
  double quantile = 1.0;
  std::string output;
  bool pbch = false;
  std::vector<Point> points;
  std::vector<int> lists;
};

[[noreturn]] void usage(const std::string &problem) {
  std::fprintf(stderr, "cb_sweep: %s\n", problem.c_str());
  std::fprintf(stderr,
               "usage: cb_sweep frames|accuracy|noise|calibrate [--al L,..] [--a A,..] [--pbch]\n"
               "  [--mode 4,3] [--family ib|uniform] [--snr a:b:step | --snr x,y,..]\n"
               "  [--frames n] [--seed s] [--threads t] [--list l] [--rntis r] [--float]\n"
               "  [--margin m] [--images dir] [--output file] [--point AL/A/SNRs ..]\n");
  std::exit(2);
}

std::vector<std::string> split(const std::string &text, char separator) {
  std::vector<std::string> parts;
  std::stringstream stream(text);
  std::string part;
  while (std::getline(stream, part, separator))
    if (!part.empty()) parts.push_back(part);
  return parts;
}

std::vector<int> int_list(const std::string &text) {
  std::vector<int> values;
  for (const std::string &part : split(text, ',')) values.push_back(std::stoi(part));
  return values;
}

// A range a:b:step or a list x,y,z
std::vector<double> snr_list(const std::string &text) {
  std::vector<double> values;
  std::vector<std::string> range = split(text, ':');
  if (range.size() == 3) {
    double start = std::stod(range[0]), stop = std::stod(range[1]), step = std::stod(range[2]);
    if (step <= 0) usage("SNR step must be positive");
    for (int i = 0; start + i * step <= stop + 1e-9; i++) values.push_back(start + i * step);
    return values;
  }
  for (const std::string &part : split(text, ',')) values.push_back(std::stod(part));
  return values;
}

Options parse(int argc, char **argv) {
  Options options;
  if (argc < 2) usage("no command");
  options.command = argv[1];
  for (int i = 2; i < argc; i++) {
    std::string name = argv[i];
    auto value = [&]() -> std::string {
      if (i + 1 >= argc) usage("missing value for " + name);
      return argv[++i];
    };
    if (name == "--images") options.images = value();
    else if (name == "--family") options.family = value();
    else if (name == "--mode") options.modes = int_list(value());
    else if (name == "--al") options.levels = int_list(value());
    else if (name == "--a") options.sizes = int_list(value());
    else if (name == "--snr") options.snr = snr_list(value());
    else if (name == "--frames") options.frames = std::stol(value());
    else if (name == "--seed") options.seed = std::stoull(value());
    else if (name == "--threads") options.threads = std::stoi(value());
    else if (name == "--list") options.list_size = std::stoi(value());
    else if (name == "--lists") options.lists = int_list(value());
    else if (name == "--rntis") options.rnti_count = std::stoi(value());
    else if (name == "--float") options.use_float = true;
    else if (name == "--noise-only") options.noise_only = true;
    else if (name == "--margin") options.margin = std::stod(value());
    else if (name == "--quantile") options.quantile = std::stod(value());
    else if (name == "--output") options.output = value();
    else if (name == "--pbch") options.pbch = true;
    else if (name == "--point") {
      std::vector<std::string> fields = split(value(), '/');
      if (fields.size() != 3) usage("--point takes AL/A/SNRs");
      options.points.push_back({std::stoi(fields[0]), std::stoi(fields[1]), snr_list(fields[2])});
    }
    else usage("unknown option " + name);
  }
  for (int mode : options.modes)
    if (mode != 3 && mode != 4) usage("mode must be 4 or 3");
  if (options.family != "ib" && options.family != "uniform") usage("family must be ib or uniform");
  if (options.rnti_count < 1 || options.rnti_count > 8) usage("RNTI count must be 1 to 8");
  if (options.list_size != 2 && options.list_size != 4 && options.list_size != 8)
    usage("list size must be 2, 4 or 8");
  if (options.threads <= 0) options.threads = std::max(1u, std::thread::hardware_concurrency());
  return options;
}

// Run body(frame) for every frame on the worker threads
void parallel(long frames, int threads, const std::function<void(long)> &body) {
  std::atomic<long> next{0};
  std::vector<std::thread> workers;
  for (int t = 0; t < threads; t++) {
    workers.emplace_back([&]() {
      for (;;) {
        long start = next.fetch_add(32);
        if (start >= frames) return;
        for (long frame = start; frame < std::min(frames, start + 32); frame++) body(frame);
      }
    });
  }
  for (std::thread &worker : workers) worker.join();
}

std::string family_name(const Options &options, int mode) {
  return options.family + std::to_string(mode);
}

sweep::Family load(const Options &options, int mode) {
  sweep::Family family;
  if (!sweep::load_family(options.images, family_name(options, mode), family)) {
    std::fprintf(stderr, "cb_sweep: cannot read the %s images in %s\n",
                 family_name(options, mode).c_str(), options.images.c_str());
    std::exit(2);
  }
  for (int s = 0; s < cbm::kNumSets; s++) {
    if (!cbm_image_check(&family.images[s * cbm::kImageBytes])) {
      std::fprintf(stderr, "cb_sweep: %s set %d fails its CRC-32\n", family.name.c_str(), s);
      std::exit(2);
    }
  }
  return family;
}

// Skip a size that does not fit the level (K > E), as the block reports it invalid
bool code_for(const Options &options, int al, int a_len, sweep::Code &code) {
  if (sweep::make_code(a_len, al, options.pbch, code)) return true;
  std::printf("%s: A=%d at AL=%d skipped, K exceeds E\n", options.command.c_str(), a_len, al);
  return false;
}

std::string config_name(const sweep::Code &code) {
  char text[96];
  std::snprintf(text, sizeof(text), "%s A=%d AL=%d (K=%d E=%d N=%d)", code.pbch ? "PBCH" : "DCI",
                code.a_len, code.al, code.model.k, code.model.e, code.model.n);
  return text;
}

std::vector<uint8_t> random_payload(const sweep::Code &code, sweep::Random &random) {
  std::vector<uint8_t> payload(code.a_len);
  for (uint8_t &bit : payload) bit = random.next() & 1;
  return payload;
}

// Bit-exact decode of one candidate through the family's snapshot
cbm_result_t decode_model(const sweep::Code &code, const Options &options,
                          const std::vector<int8_t> &llrs, const uint8_t *images,
                          const uint16_t *boundary) {
  cbm_result_t result;
  cbm_decode_snapshot(llrs.data(), code.a_len, code.pbch ? 1 : 0, code.al, options.list_size,
                      options.rnti_count, kRntiList, images, 0xFFFF, boundary, 0, 0, &result);
  return result;
}

cb_float_result decode_float(const sweep::Code &code, const Options &options,
                             const std::vector<double> &llrs) {
  cb_float_code float_code{code.model.n_log2, code.model.k, code.a_len, code.pbch ? 1 : 0,
                           code.model.frozen.data(), code.interleaver.data()};
  cb_float_options float_options{options.list_size, 0};
  std::vector<double> values = sweep::rate_recover_float(code, llrs);
  cb_float_result result;
  cb_float_decode(&float_code, &float_options, values.data(), kRntiList, options.rnti_count,
                  &result);
  return result;
}

bool model_correct(const cbm_result_t &result, const std::vector<uint8_t> &payload, int rnti) {
  if (result.status != CBM_STATUS_OK) return false;
  if (result.rnti_index != rnti) return false;
  return std::equal(payload.begin(), payload.end(), result.payload);
}

bool float_correct(const cb_float_result &result, const std::vector<uint8_t> &payload, int rnti) {
  if (result.status != CB_FLOAT_PASS) return false;
  if (result.rnti_index != rnti) return false;
  return std::equal(payload.begin(), payload.end(), result.bits);
}

// Es/N0 where the BLER curve crosses 1%, by interpolating log BLER
bool crossing(const std::vector<double> &snr, const std::vector<double> &bler, double &point) {
  for (size_t i = 1; i < bler.size() && bler[i] >= 0; i++) {
    if (bler[i - 1] >= kBlerTarget && bler[i] < kBlerTarget) {
      double high = std::log10(std::max(bler[i - 1], 1e-9));
      double low = std::log10(std::max(bler[i], 0.5 / 1e9));
      if (bler[i] == 0) low = std::log10(kBlerTarget) - 1.0;
      double t = (high - std::log10(kBlerTarget)) / (high - low);
      point = snr[i - 1] + t * (snr[i] - snr[i - 1]);
      return true;
    }
  }
  return false;
}

// Payload and rate-matched bits, one frame a line, for the check against the generator
int run_frames(const Options &options) {
  for (int al : options.levels) {
    for (int a_len : options.sizes) {
      sweep::Code code;
      if (!code_for(options, al, a_len, code)) continue;
      for (long frame = 0; frame < options.frames; frame++) {
        sweep::Random random(sweep::mix_seed(options.seed, al, a_len, frame));
        std::vector<uint8_t> payload = random_payload(code, random);
        int rnti = kRntiList[frame % 8];
        std::vector<uint8_t> bits = sweep::encode(code, payload, rnti);
        std::printf("%d %d %d %d 0x%04x ", code.pbch ? 1 : 0, code.a_len, al, rnti, rnti);
        for (uint8_t bit : payload) std::putchar('0' + bit);
        std::putchar(' ');
        for (uint8_t bit : bits) std::putchar('0' + bit);
        std::putchar('\n');
      }
    }
  }
  return 0;
}

int run_accuracy(const Options &options) {
  std::vector<sweep::Family> families;
  for (int mode : options.modes) families.push_back(load(options, mode));
  if (options.snr.size() < 2 && options.points.empty()) usage("accuracy needs an SNR range");
  bool all_met = true;
  std::vector<Point> points = options.points;
  if (points.empty())
    for (int al : options.levels)
      for (int a_len : options.sizes) points.push_back({al, a_len, options.snr});

  for (const Point &config : points) {
    {
      int al = config.al;
      int a_len = config.a_len;
      Options local = options;
      local.snr = config.snr;
      sweep::Code code;
      if (!code_for(options, al, a_len, code)) continue;
      std::printf("accuracy: %s, L=%d, %ld frames per point, seed %llu\n", config_name(code).c_str(),
                  options.list_size, options.frames, static_cast<unsigned long long>(options.seed));
      std::printf("  Es/N0 dB   float");
      for (const sweep::Family &family : families) std::printf("  %9s", family.name.c_str());
      std::printf("\n");
      std::fflush(stdout);

      // Sweep up until every decoder is below half the target. A decoder is left out
      // once it is below a quarter of the target, to save time at high SNR.
      std::vector<double> snr_done;
      std::vector<bool> active(families.size() + 1, true);
      std::vector<std::vector<double>> bler(families.size() + 1);
      for (size_t point = 0; point < local.snr.size(); point++) {
        double snr = local.snr[point];
        std::vector<std::atomic<long>> errors(families.size() + 1);
        for (auto &count : errors) count = 0;
        parallel(options.frames, options.threads, [&](long frame) {
          sweep::Random random(sweep::mix_seed(options.seed, 1000 * al + a_len,
                                               static_cast<uint64_t>(std::llround(snr * 1000) + 100000),
                                               frame));
          std::vector<uint8_t> payload = random_payload(code, random);
          int rnti = static_cast<int>(random.next() % options.rnti_count);
          std::vector<double> llrs = sweep::qpsk_llrs(sweep::encode(code, payload, kRntiList[rnti]),
                                                      snr, random);
          int expected = code.pbch ? CBM_RNTI_NONE : rnti;
          if (active[0] &&
              !float_correct(decode_float(code, options, llrs), payload, code.pbch ? 0 : rnti))
            errors[0]++;
          std::vector<int8_t> quantized = sweep::to_int8(llrs);
          for (size_t f = 0; f < families.size(); f++) {
            if (!active[f + 1]) continue;
            cbm_result_t result = decode_model(code, options, quantized, families[f].images.data(),
                                               families[f].boundary);
            if (!model_correct(result, payload, expected)) errors[f + 1]++;
          }
        });

        snr_done.push_back(snr);
        bool below = true;
        std::printf("  %8.2f", snr);
        for (size_t d = 0; d < errors.size(); d++) {
          if (!active[d]) {
            bler[d].push_back(-1.0);
            std::printf("  %9s", "-");
            continue;
          }
          double rate = static_cast<double>(errors[d]) / options.frames;
          bler[d].push_back(rate);
          below = below && rate < kBlerTarget / 2;
          std::printf("  %9.5f", rate);
          bool reached = std::any_of(bler[d].begin(), bler[d].end(),
                                     [](double value) { return value >= kBlerTarget; });
          if (reached && rate < kBlerTarget / 4) active[d] = false;
        }
        std::printf("\n");
        std::fflush(stdout);
        if (below) break;
      }

      // Gaps at 1% block error
      double reference = 0;
      if (!crossing(snr_done, bler[0], reference)) {
        std::printf("  float: 1%% BLER not bracketed by the SNR range: MISSED\n");
        all_met = false;
        continue;
      }
      std::printf("  float: 1%% BLER at %.2f dB\n", reference);
      for (size_t f = 0; f < families.size(); f++) {
        double target = families[f].three_bit ? kGapTarget3 : kGapTarget4;
        double point = 0;
        if (!crossing(snr_done, bler[f + 1], point)) {
          std::printf("  %s: 1%% BLER not bracketed by the SNR range: MISSED\n",
                      families[f].name.c_str());
          all_met = false;
          continue;
        }
        bool met = point - reference <= target;
        all_met = all_met && met;
        std::printf("  %s: 1%% BLER at %.2f dB, gap %.2f dB, target %.1f dB: %s\n",
                    families[f].name.c_str(), point, point - reference, target,
                    met ? "met" : "MISSED");
      }
      std::fflush(stdout);
    }
  }
  std::printf("accuracy: %s\n", all_met ? "all targets met" : "target MISSED");
  return all_met ? 0 : 1;
}

int run_noise(const Options &options) {
  std::vector<sweep::Family> families;
  for (int mode : options.modes) families.push_back(load(options, mode));
  if (options.snr.empty() && options.points.empty()) usage("noise needs SNR points");
  bool all_met = true;
  std::vector<Point> points = options.points;
  if (points.empty())
    for (int al : options.levels)
      for (int a_len : options.sizes) points.push_back({al, a_len, options.snr});

  for (const Point &config : points) {
    {
      int al = config.al;
      int a_len = config.a_len;
      Options local = options;
      local.snr = config.snr;
      sweep::Code code;
      if (!code_for(options, al, a_len, code)) continue;
      sweep::CycleEstimate estimate = sweep::estimate_cycles(code, options.list_size);
      long total = options.frames * static_cast<long>(local.snr.size());
      std::printf("noise: %s, L=%d, %d RNTIs, %ld noise-only frames at Es/N0 %s dB, seed %llu\n",
                  config_name(code).c_str(), options.list_size, options.rnti_count, total,
                  [&]() {
                    std::string text;
                    for (double snr : local.snr) text += (text.empty() ? "" : ",") + std::to_string(snr).substr(0, 5);
                    return text;
                  }().c_str(),
                  static_cast<unsigned long long>(options.seed));
      std::printf("  full decode estimate %d cycles\n", estimate.full);

      std::vector<std::atomic<long>> cycles(families.size()), alarms(families.size());
      std::vector<std::atomic<long>> checkpoint_stops(families.size()), crc_stops(families.size());
      std::atomic<long> float_alarms{0};
      for (size_t f = 0; f < families.size(); f++) cycles[f] = alarms[f] = checkpoint_stops[f] = crc_stops[f] = 0;

      std::atomic<long> done{0};
      parallel(total, options.threads, [&](long index) {
        double snr = local.snr[index % local.snr.size()];
        sweep::Random random(sweep::mix_seed(options.seed ^ 0x6E6F697365ull, 1000 * al + a_len,
                                             static_cast<uint64_t>(index % local.snr.size()),
                                             index / local.snr.size()));
        std::vector<double> llrs = sweep::noise_llrs(code.model.e, snr, random);
        std::vector<int8_t> quantized = sweep::to_int8(llrs);
        for (size_t f = 0; f < families.size(); f++) {
          cbm_result_t result = decode_model(code, options, quantized, families[f].images.data(),
                                             families[f].boundary);
          cycles[f] += sweep::cycles_at(estimate, result.leaves);
          if (result.status == CBM_STATUS_OK) alarms[f]++;
          if (result.status == CBM_STATUS_EARLY_TERM) {
            bool checkpoint = result.leaves < code.model.n;
            (checkpoint ? checkpoint_stops[f] : crc_stops[f])++;
          }
        }
        if (options.use_float && decode_float(code, options, llrs).status == CB_FLOAT_PASS)
          float_alarms++;
        long count = ++done;
        if (count % 50000 == 0) {
          std::printf("  %ld of %ld decoded\n", count, total);
          std::fflush(stdout);
        }
      });

      if (options.use_float)
        std::printf("  float: %ld false alarms in %ld (%.2e)\n", float_alarms.load(), total,
                    static_cast<double>(float_alarms) / total);
      for (size_t f = 0; f < families.size(); f++) {
        double share = static_cast<double>(cycles[f]) / total / estimate.full;
        bool met = share <= kShareTarget;
        std::printf("  %s: mean cycles %.1f%% of a full decode (%ld stopped early), target %.0f%%: %s\n",
                    families[f].name.c_str(), 100.0 * share,
                    checkpoint_stops[f].load() + crc_stops[f].load(), 100.0 * kShareTarget,
                    met ? "met" : "MISSED");
        all_met = all_met && met;
        std::printf("  %s: %ld false alarms in %ld (%.2e)", families[f].name.c_str(),
                    alarms[f].load(), total, static_cast<double>(alarms[f]) / total);
        if (options.use_float) {
          bool alarm_met = alarms[f] <= kFalseAlarmRatio * float_alarms;
          all_met = all_met && alarm_met;
          std::printf(", target at most %.1f x float: %s", kFalseAlarmRatio,
                      alarm_met ? "met" : "MISSED");
        }
        std::printf("\n");
      }
      std::fflush(stdout);
    }
  }
  std::printf("noise: %s\n", all_met ? "all targets met" : "target MISSED");
  return all_met ? 0 : 1;
}


// Best metric at each checkpoint of correctly decoded frames, per set
int run_calibrate(const Options &options) {
  if (options.snr.empty() && options.points.empty()) usage("calibrate needs SNR points");
  std::vector<sweep::Family> families;
  for (int mode : options.modes) families.push_back(load(options, mode));

  // Images with every threshold off, and with only checkpoint c at 0
  std::vector<std::vector<std::vector<uint8_t>>> variants(families.size());
  for (size_t f = 0; f < families.size(); f++) {
    for (int v = 0; v < 4; v++) {
      std::vector<uint8_t> images = families[f].images;
      for (int s = 0; s < cbm::kNumSets; s++)
        for (int c = 0; c < 3; c++)
          sweep::set_termination(&images[s * cbm::kImageBytes], c, v == c + 1 ? 0 : kDisabled);
      variants[f].push_back(images);
    }
  }

  std::mutex lock;
  std::vector<std::vector<std::vector<std::vector<int>>>> metrics(
      families.size(), std::vector<std::vector<std::vector<int>>>(
                           cbm::kNumSets, std::vector<std::vector<int>>(3)));
  std::vector<std::vector<long>> samples(families.size(), std::vector<long>(cbm::kNumSets, 0));

  std::vector<Point> points = options.points;
  if (points.empty())
    for (int al : options.levels)
      for (int a_len : options.sizes) points.push_back({al, a_len, options.snr});

  std::vector<int> lists = options.lists;
  if (lists.empty()) lists.push_back(options.list_size);

  for (int list_size : lists) {
    for (const Point &config : points) {
      Options local = options;
      local.list_size = list_size;
      int al = config.al;
      int a_len = config.a_len;
      const std::vector<double> &snrs = config.snr;
      sweep::Code code;
      if (!code_for(options, al, a_len, code)) continue;
      std::printf("calibrate: %s, L=%d, %ld frames at each of %zu points from %.2f to %.2f dB\n",
                  config_name(code).c_str(), local.list_size, options.frames, snrs.size(),
                  snrs.front(), snrs.back());
      std::fflush(stdout);
      long total = options.frames * static_cast<long>(snrs.size());
      parallel(total, options.threads, [&](long index) {
        size_t point = index % snrs.size();
        double snr = snrs[point];
        sweep::Random random(sweep::mix_seed(options.seed ^ 0x63616C6962ull, 1000 * al + a_len,
                                             point, index / snrs.size()));
        std::vector<uint8_t> payload = random_payload(code, random);
        int rnti = static_cast<int>(random.next() % options.rnti_count);
        std::vector<int8_t> llrs = sweep::to_int8(
            options.noise_only
                ? sweep::noise_llrs(code.model.e, snr, random)
                : sweep::qpsk_llrs(sweep::encode(code, payload, kRntiList[rnti]), snr, random));
        int expected = code.pbch ? CBM_RNTI_NONE : rnti;

        for (size_t f = 0; f < families.size(); f++) {
          cbm_result_t result = decode_model(code, local, llrs, variants[f][0].data(),
                                             families[f].boundary);
          if (!options.noise_only && !model_correct(result, payload, expected)) continue;
          int metric[3];
          for (int c = 0; c < 3; c++) {
            cbm_result_t stop = decode_model(code, local, llrs, variants[f][c + 1].data(),
                                             families[f].boundary);
            metric[c] = stop.status == CBM_STATUS_EARLY_TERM ? stop.metric : 0;
          }
          std::lock_guard<std::mutex> guard(lock);
          samples[f][result.set]++;
          for (int c = 0; c < 3; c++) metrics[f][result.set][c].push_back(metric[c]);
        }
      });
    }
  }

  // Thresholds above the chosen quantile of correct frames, by the margin
  std::FILE *output = options.output.empty() ? nullptr : std::fopen(options.output.c_str(), "w");
  if (!options.output.empty() && !output) {
    std::fprintf(stderr, "cb_sweep: cannot write %s\n", options.output.c_str());
    return 2;
  }
  auto quantile = [](std::vector<int> &values, double q) {
    std::sort(values.begin(), values.end());
    size_t index = static_cast<size_t>(std::ceil(q * values.size()));
    return values[std::min(values.size() - 1, index == 0 ? 0 : index - 1)];
  };
  for (size_t f = 0; f < families.size(); f++) {
    std::printf("calibrate: %s %s metrics, thresholds at quantile %.4f and margin %.2f\n",
                families[f].name.c_str(), options.noise_only ? "noise-only" : "correct-frame",
                options.quantile, options.margin);
    std::printf("  set  frames  median C1/C2/C3     q C1/C2/C3        max C1/C2/C3     ->  C1 C2 C3\n");
    for (int s = 0; s < cbm::kNumSets; s++) {
      int threshold[3], median[3] = {-1, -1, -1}, high[3] = {-1, -1, -1}, most[3] = {-1, -1, -1};
      for (int c = 0; c < 3; c++) {
        std::vector<int> &values = metrics[f][s][c];
        threshold[c] = kDisabled;
        if (values.empty()) continue;
        median[c] = quantile(values, 0.5);
        high[c] = quantile(values, options.quantile);
        most[c] = values.back();
        threshold[c] = std::min(kDisabled - 1, static_cast<int>(std::ceil(high[c] * options.margin)) + 1);
      }
      std::printf("  %3d  %6zu  %5d %5d %5d   %5d %5d %5d   %5d %5d %5d  ->  %d %d %d\n", s,
                  metrics[f][s][0].size(), median[0], median[1], median[2], high[0], high[1],
                  high[2], most[0], most[1], most[2], threshold[0], threshold[1], threshold[2]);
      if (output)
        std::fprintf(output, "%s %d %d %d %d\n", families[f].name.c_str(), s, threshold[0],
                     threshold[1], threshold[2]);
    }
  }
  if (output) std::fclose(output);
  std::fflush(stdout);
  return 0;
}

}  // namespace

int main(int argc, char **argv) {
  Options options = parse(argc, argv);
  if (options.command == "frames") return run_frames(options);
  if (options.command == "accuracy") return run_accuracy(options);
  if (options.command == "noise") return run_noise(options);
  if (options.command == "calibrate") return run_calibrate(options);
  usage("unknown command " + options.command);
}
