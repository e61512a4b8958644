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
constexpr int kMinSamples = 1000;
constexpr int kMinCodeSamples = 200;
constexpr uint16_t kRntiList[8] = {0x4601, 0x1234, 0xFFFF, 0x0001, 0xBEEF, 0x5A5A, 0x00C3, 0x8000};

// One code with its own SNR points
struct Point {
  int al;
  int a_len;
  std::vector<double> snr;
  bool pbch = false;
};

struct Options {
  std::string command;
  std::string images = "tables/images";
  std::vector<std::string> families = {"ib"};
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
               "usage: cb_sweep frames|accuracy|noise|calibrate|study [--al L,..] [--a A,..] [--pbch]\n"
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
    else if (name == "--family") options.families = split(value(), ',');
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
      if (fields.size() != 3) usage("--point takes AL/A/SNRs, A being pbch for PBCH");
      bool pbch = fields[1] == "pbch";
      options.points.push_back({std::stoi(fields[0]), pbch ? 32 : std::stoi(fields[1]),
                                snr_list(fields[2]), pbch});
    }
    else usage("unknown option " + name);
  }
  for (int mode : options.modes)
    if (mode != 3 && mode != 4) usage("mode must be 4 or 3");
  for (const std::string &family : options.families)
    if (family != "ib" && family != "uniform") usage("family must be ib or uniform");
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

sweep::Family load(const Options &options, const std::string &base, int mode) {
  sweep::Family family;
  std::string name = base + std::to_string(mode);
  if (!sweep::load_family(options.images, name, family)) {
    std::fprintf(stderr, "cb_sweep: cannot read the %s images in %s\n", name.c_str(),
                 options.images.c_str());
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

// Every family and index width of the options, in command-line order
std::vector<sweep::Family> load_all(const Options &options) {
  std::vector<sweep::Family> families;
  for (const std::string &base : options.families)
    for (int mode : options.modes) families.push_back(load(options, base, mode));
  return families;
}

// Skip a size that does not fit the level (K > E), as the block reports it invalid
bool code_for(const Options &options, int al, int a_len, sweep::Code &code, bool pbch = false) {
  if (sweep::make_code(a_len, al, pbch || options.pbch, code)) return true;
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
  std::vector<sweep::Family> families = load_all(options);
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
      if (!code_for(options, al, a_len, code, config.pbch)) continue;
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

// Outcome of one noise-only decode for one family
struct NoiseOutcome {
  int status = 0;
  int set = 0;
  int leaves = 0;
  int metric[3] = {-1, -1, -1};
};

std::string percentiles(std::vector<int> values) {
  if (values.empty()) return "none";
  std::sort(values.begin(), values.end());
  char text[64];
  size_t count = values.size();
  std::snprintf(text, sizeof(text), "%d/%d/%d", values[count / 10], values[count / 2],
                values[count - 1 - count / 10]);
  return text;
}

int run_noise(const Options &options) {
  std::vector<sweep::Family> families = load_all(options);
  if (options.snr.empty() && options.points.empty()) usage("noise needs SNR points");
  size_t family_count = families.size();
  bool all_met = true;
  std::vector<Point> points = options.points;
  if (points.empty())
    for (int al : options.levels)
      for (int a_len : options.sizes) points.push_back({al, a_len, options.snr});

  for (const Point &config : points) {
    int al = config.al;
    int a_len = config.a_len;
    sweep::Code code;
    if (!code_for(options, al, a_len, code, config.pbch)) continue;
    int code_class = code.model.code_class;
    sweep::CycleEstimate estimate = sweep::estimate_cycles(code, options.list_size);
    long total = options.frames * static_cast<long>(config.snr.size());
    std::string snr_text;
    for (double snr : config.snr) {
      char value[16];
      std::snprintf(value, sizeof(value), "%s%.2f", snr_text.empty() ? "" : ",", snr);
      snr_text += value;
    }
    std::printf("noise: %s class %d, L=%d, %d RNTIs, %ld noise-only frames at Es/N0 %s dB, "
                "seed %llu, %d threads\n",
                config_name(code).c_str(), code_class, options.list_size, options.rnti_count, total,
                snr_text.c_str(), static_cast<unsigned long long>(options.seed), options.threads);
    std::printf("  full decode estimate %d cycles, checkpoints at %d/%d/%d\n", estimate.full,
                estimate.checkpoint[0], estimate.checkpoint[1], estimate.checkpoint[2]);
    std::fflush(stdout);

    std::vector<NoiseOutcome> outcomes(total * family_count);
    std::vector<uint8_t> float_alarm(total, 0);
    std::atomic<long> done{0};
    parallel(total, options.threads, [&](long index) {
      double snr = config.snr[index % config.snr.size()];
      sweep::Random random(sweep::mix_seed(options.seed ^ 0x6E6F697365ull, 1000 * al + a_len,
                                           static_cast<uint64_t>(index % config.snr.size()),
                                           index / config.snr.size()));
      std::vector<double> llrs = sweep::noise_llrs(code.model.e, snr, random);
      std::vector<int8_t> quantized = sweep::to_int8(llrs);
      for (size_t f = 0; f < family_count; f++) {
        cbm_result_t result = decode_model(code, options, quantized, families[f].images.data(),
                                           families[f].boundary);
        NoiseOutcome &outcome = outcomes[index * family_count + f];
        outcome.status = result.status;
        outcome.set = result.set;
        outcome.leaves = result.leaves;
        for (int k = 0; k < 3; k++) outcome.metric[k] = result.checkpoint_metric[k];
      }
      if (options.use_float && decode_float(code, options, llrs).status == CB_FLOAT_PASS)
        float_alarm[index] = 1;
      long count = ++done;
      if (count % 50000 == 0) {
        std::printf("  %ld of %ld decoded\n", count, total);
        std::fflush(stdout);
      }
    });

    long float_alarms = 0;
    for (uint8_t alarm : float_alarm) float_alarms += alarm;
    if (options.use_float)
      std::printf("  float: %ld false alarms in %ld (%.2e)\n", float_alarms, total,
                  static_cast<double>(float_alarms) / total);

    for (size_t f = 0; f < family_count; f++) {
      long cycles = 0, alarms = 0, failed_stops = 0;
      long reached[3] = {0, 0, 0}, stops[3] = {0, 0, 0};
      std::vector<int> metrics[3];
      for (long index = 0; index < total; index++) {
        const NoiseOutcome &outcome = outcomes[index * family_count + f];
        cycles += sweep::cycles_at(estimate, outcome.leaves);
        alarms += outcome.status == CBM_STATUS_OK ? 1 : 0;
        int last = -1;
        for (int k = 0; k < 3; k++) {
          if (outcome.metric[k] < 0) continue;
          reached[k]++;
          metrics[k].push_back(outcome.metric[k]);
          last = k;
        }
        if (outcome.status != CBM_STATUS_EARLY_TERM) continue;
        const uint8_t *image = &families[f].images[outcome.set * cbm::kImageBytes];
        if (last >= 0 && outcome.metric[last] > sweep::termination(image, code_class, last))
          stops[last]++;
        else
          failed_stops++;
      }

      double share = static_cast<double>(cycles) / total / estimate.full;
      bool met = share <= kShareTarget;
      std::printf("  %s: mean cycles %.1f%% of a full decode, target %.0f%%: %s\n",
                  families[f].name.c_str(), 100.0 * share, 100.0 * kShareTarget,
                  met ? "met" : "MISSED");
      std::printf("  %s: stops at checkpoints %ld/%ld/%ld, on failed CRC bits %ld, "
                  "full decodes %ld\n",
                  families[f].name.c_str(), stops[0], stops[1], stops[2], failed_stops,
                  total - stops[0] - stops[1] - stops[2] - failed_stops);
      for (int k = 0; k < 3; k++)
        std::printf("  %s: checkpoint %d reached by %ld, best metric 10/50/90%% %s\n",
                    families[f].name.c_str(), k + 1, reached[k], percentiles(metrics[k]).c_str());
      all_met = all_met && met;
      std::printf("  %s: %ld false alarms in %ld (%.2e)", families[f].name.c_str(), alarms, total,
                  static_cast<double>(alarms) / total);
      if (options.use_float) {
        bool alarm_met = alarms <= kFalseAlarmRatio * float_alarms;
        all_met = all_met && alarm_met;
        std::printf(", float %ld, ratio %s, target at most %.1f x float: %s", float_alarms,
                    float_alarms ? std::to_string(static_cast<double>(alarms) / float_alarms).substr(0, 4).c_str()
                                 : "n/a",
                    kFalseAlarmRatio, alarm_met ? "met" : "MISSED");
      }
      std::printf("\n");
    }
    std::fflush(stdout);
  }
  std::printf("noise: %s\n", all_met ? "all targets met" : "target MISSED");
  return all_met ? 0 : 1;
}


// Smallest C that at most 0.1% of the sorted values exceed
int quantile_999(const std::vector<int> &sorted) {
  size_t count = sorted.size();
  return sorted[(999 * count + 999) / 1000 - 1];
}

// Checkpoint values of one decode with every threshold off
struct Trace {
  bool correct = false;
  int set = 0;
  int leaves = 0;
  int metric[3] = {-1, -1, -1};
  int ratio[3] = {-1, -1, -1};
};

// Best metric relative to the rate-0 weight of its path, 256 for a metric equal to it
int ratio_of(const cbm_result_t &result, int k) {
  if (result.checkpoint_metric[k] < 0) return -1;
  return 256 * result.checkpoint_metric[k] / std::max(1, result.checkpoint_weight[k]);
}

// Noise-only decodes against valid ones at each checkpoint, for two stop statistics
int run_study(const Options &options) {
  if (options.points.empty()) usage("study needs --point");
  std::vector<sweep::Family> families = load_all(options);
  size_t family_count = families.size();
  std::vector<std::vector<uint8_t>> open_images(family_count);
  for (size_t f = 0; f < family_count; f++) {
    open_images[f] = families[f].images;
    for (int s = 0; s < cbm::kNumSets; s++)
      for (int c = 0; c < cbm::kNumClasses; c++)
        for (int k = 0; k < 3; k++)
          sweep::set_termination(&open_images[f][s * cbm::kImageBytes], c, k, kDisabled);
  }

  for (const Point &config : options.points) {
    sweep::Code code;
    if (!code_for(options, config.al, config.a_len, code, config.pbch)) continue;
    double snr = config.snr.front();
    sweep::CycleEstimate estimate = sweep::estimate_cycles(code, options.list_size);
    std::printf("study: %s class %d, L=%d, %ld valid and %ld noise-only frames at %.2f dB\n",
                config_name(code).c_str(), code.model.code_class, options.list_size,
                options.frames, options.frames, snr);
    std::printf("  cycle estimate at the checkpoints %d/%d/%d of %d (%.0f%%/%.0f%%/%.0f%%)\n",
                estimate.checkpoint[0], estimate.checkpoint[1], estimate.checkpoint[2],
                estimate.full, 100.0 * estimate.checkpoint[0] / estimate.full,
                100.0 * estimate.checkpoint[1] / estimate.full,
                100.0 * estimate.checkpoint[2] / estimate.full);

    std::vector<Trace> valid(options.frames * family_count), noise(options.frames * family_count);
    parallel(options.frames, options.threads, [&](long frame) {
      sweep::Random random(sweep::mix_seed(options.seed ^ 0x7374756479ull,
                                           1000 * config.al + code.a_len + (code.pbch ? 500 : 0),
                                           static_cast<uint64_t>(std::llround(snr * 1000) + 100000),
                                           frame));
      std::vector<uint8_t> payload = random_payload(code, random);
      int rnti = static_cast<int>(random.next() % options.rnti_count);
      std::vector<int8_t> signal =
          sweep::to_int8(sweep::qpsk_llrs(sweep::encode(code, payload, kRntiList[rnti]), snr, random));
      std::vector<int8_t> empty = sweep::to_int8(sweep::noise_llrs(code.model.e, snr, random));
      int expected = code.pbch ? CBM_RNTI_NONE : rnti;
      for (size_t f = 0; f < family_count; f++) {
        for (int kind = 0; kind < 2; kind++) {
          cbm_result_t result = decode_model(code, options, kind ? empty : signal,
                                             open_images[f].data(), families[f].boundary);
          Trace &trace = (kind ? noise : valid)[frame * family_count + f];
          trace.correct = model_correct(result, payload, expected);
          trace.set = result.set;
          trace.leaves = result.leaves;
          for (int k = 0; k < 3; k++) {
            trace.metric[k] = result.checkpoint_metric[k];
            trace.ratio[k] = ratio_of(result, k);
          }
        }
      }
    });

    for (size_t f = 0; f < family_count; f++) {
      // Thresholds at the 99.9% point of the correct decodes
      int metric_limit[3], ratio_limit[3];
      long correct = 0;
      for (int k = 0; k < 3; k++) {
        std::vector<int> metrics, ratios;
        for (long frame = 0; frame < options.frames; frame++) {
          const Trace &trace = valid[frame * family_count + f];
          if (!trace.correct || trace.metric[k] < 0) continue;
          metrics.push_back(trace.metric[k]);
          ratios.push_back(trace.ratio[k]);
        }
        metric_limit[k] = ratio_limit[k] = kDisabled;
        if (static_cast<int>(metrics.size()) < kMinSamples) continue;
        std::sort(metrics.begin(), metrics.end());
        std::sort(ratios.begin(), ratios.end());
        metric_limit[k] = quantile_999(metrics);
        ratio_limit[k] = quantile_999(ratios);
      }
      for (long frame = 0; frame < options.frames; frame++)
        correct += valid[frame * family_count + f].correct ? 1 : 0;

      // Noise-only cycles and correct decodes lost under each rule
      for (int rule = 0; rule < 2; rule++) {
        const int *limit = rule ? ratio_limit : metric_limit;
        long cycles = 0, stops[3] = {0, 0, 0}, lost = 0;
        std::vector<int> values[3];
        for (long frame = 0; frame < options.frames; frame++) {
          const Trace &trace = noise[frame * family_count + f];
          int cost = sweep::cycles_at(estimate, trace.leaves);
          for (int k = 0; k < 3; k++) {
            int value = rule ? trace.ratio[k] : trace.metric[k];
            if (value < 0) continue;
            values[k].push_back(value);
            if (value > limit[k] && estimate.checkpoint[k] < cost) {
              cost = estimate.checkpoint[k];
              stops[k]++;
              break;
            }
          }
          cycles += cost;
          const Trace &good = valid[frame * family_count + f];
          if (!good.correct) continue;
          for (int k = 0; k < 3; k++) {
            int value = rule ? good.ratio[k] : good.metric[k];
            if (value >= 0 && value > limit[k]) {
              lost++;
              break;
            }
          }
        }
        std::printf("  %s %-6s limits %d/%d/%d, noise 10/50/90%% %s | %s | %s\n",
                    families[f].name.c_str(), rule ? "ratio" : "metric", limit[0], limit[1],
                    limit[2], percentiles(values[0]).c_str(), percentiles(values[1]).c_str(),
                    percentiles(values[2]).c_str());
        std::printf("  %s %-6s noise stops %ld/%ld/%ld, cycles %.1f%%, correct decodes lost "
                    "%ld of %ld\n",
                    families[f].name.c_str(), rule ? "ratio" : "metric", stops[0], stops[1],
                    stops[2], 100.0 * cycles / options.frames / estimate.full, lost, correct);
      }

      // Lowest set below which at most 0.1% of the correct decodes fall
      std::vector<long> valid_sets(cbm::kNumSets, 0), noise_sets(cbm::kNumSets, 0);
      for (long frame = 0; frame < options.frames; frame++) {
        const Trace &trace = valid[frame * family_count + f];
        if (trace.correct) valid_sets[trace.set]++;
        noise_sets[noise[frame * family_count + f].set]++;
      }
      int floor = 0;
      long below = 0;
      while (floor + 1 < cbm::kNumSets && 1000 * (below + valid_sets[floor]) <= correct)
        below += valid_sets[floor++];
      std::string valid_text, noise_text;
      for (int set = 0; set < cbm::kNumSets; set++) {
        valid_text += " " + std::to_string(valid_sets[set]);
        noise_text += " " + std::to_string(noise_sets[set]);
      }
      std::printf("  %s sets of correct decodes%s\n", families[f].name.c_str(), valid_text.c_str());
      std::printf("  %s sets of noise-only decodes%s\n", families[f].name.c_str(), noise_text.c_str());

      // Stop at the first checkpoint below that set, else by the metric limits
      long cycles = 0, floored = 0;
      for (long frame = 0; frame < options.frames; frame++) {
        const Trace &trace = noise[frame * family_count + f];
        int cost = sweep::cycles_at(estimate, trace.leaves);
        if (trace.set < floor && trace.metric[0] >= 0) {
          cost = std::min(cost, estimate.checkpoint[0]);
          floored++;
        } else {
          for (int k = 0; k < 3; k++) {
            if (trace.metric[k] >= 0 && trace.metric[k] > metric_limit[k]) {
              cost = std::min(cost, estimate.checkpoint[k]);
              break;
            }
          }
        }
        cycles += cost;
      }
      std::printf("  %s set floor %d (%ld correct decodes below it), noise stops below it %ld, "
                  "cycles with the metric limits %.1f%%\n",
                  families[f].name.c_str(), floor, below, floored,
                  100.0 * cycles / options.frames / estimate.full);
    }
    std::fflush(stdout);
  }
  return 0;
}

// Outcome of one calibration frame for one family
struct Outcome {
  bool correct = false;
  int set = 0;
  int metric[3] = {-1, -1, -1};
};

int run_calibrate(const Options &options) {
  if (options.points.empty()) usage("calibrate needs --point");
  std::vector<sweep::Family> families = load_all(options);
  size_t family_count = families.size();

  // Every threshold off, so that each decode runs to the end and reports its checkpoint metrics
  std::vector<std::vector<uint8_t>> open_images(family_count);
  for (size_t f = 0; f < family_count; f++) {
    open_images[f] = families[f].images;
    for (int s = 0; s < cbm::kNumSets; s++)
      for (int c = 0; c < cbm::kNumClasses; c++)
        for (int k = 0; k < 3; k++)
          sweep::set_termination(&open_images[f][s * cbm::kImageBytes], c, k, kDisabled);
  }

  std::vector<int> lists = options.lists;
  if (lists.empty()) lists.push_back(options.list_size);

  // Metrics of correct decodes by list, code, family, set and checkpoint
  using Pool = std::vector<int>;
  size_t run_count = lists.size() * options.points.size();
  std::vector<std::vector<std::vector<Pool>>> pool(
      run_count, std::vector<std::vector<Pool>>(family_count, std::vector<Pool>(cbm::kNumSets * 3)));
  std::vector<int> run_class(run_count, -1);
  auto slot = [](int set, int k) { return set * 3 + k; };

  for (size_t li = 0; li < lists.size(); li++) {
    Options local = options;
    local.list_size = lists[li];
    for (size_t pi = 0; pi < options.points.size(); pi++) {
      const Point &config = options.points[pi];
      size_t run = li * options.points.size() + pi;
      sweep::Code code;
      if (!code_for(options, config.al, config.a_len, code, config.pbch)) continue;
      int code_class = code.model.code_class;
      run_class[run] = code_class;
      std::printf("calibrate: %s class %d, L=%d, %ld frames a point from %.2f dB\n",
                  config_name(code).c_str(), code_class, local.list_size, options.frames,
                  config.snr.front());
      std::printf("  Es/N0 dB");
      for (const sweep::Family &family : families) std::printf("  %9s", family.name.c_str());
      std::printf("  sets\n");
      std::fflush(stdout);

      // Decode every point until the sets run out at the top
      std::vector<std::vector<Outcome>> outcomes;
      std::vector<std::vector<long>> errors;
      for (size_t point = 0; point < config.snr.size(); point++) {
        double snr = config.snr[point];
        std::vector<Outcome> results(options.frames * family_count);
        parallel(options.frames, options.threads, [&](long frame) {
          sweep::Random random(sweep::mix_seed(
              options.seed ^ 0x63616C6962ull, 1000 * config.al + code.a_len + (code.pbch ? 500 : 0),
              static_cast<uint64_t>(std::llround(snr * 1000) + 100000), frame));
          std::vector<uint8_t> payload = random_payload(code, random);
          int rnti = static_cast<int>(random.next() % options.rnti_count);
          std::vector<int8_t> llrs =
              sweep::to_int8(sweep::qpsk_llrs(sweep::encode(code, payload, kRntiList[rnti]), snr, random));
          int expected = code.pbch ? CBM_RNTI_NONE : rnti;
          for (size_t f = 0; f < family_count; f++) {
            cbm_result_t result = decode_model(code, local, llrs, open_images[f].data(),
                                               families[f].boundary);
            Outcome &outcome = results[frame * family_count + f];
            outcome.correct = model_correct(result, payload, expected);
            outcome.set = result.set;
            for (int k = 0; k < 3; k++) outcome.metric[k] = result.checkpoint_metric[k];
          }
        });

        std::vector<long> wrong(family_count, 0);
        int low = cbm::kNumSets, high = -1;
        for (long frame = 0; frame < options.frames; frame++) {
          for (size_t f = 0; f < family_count; f++) {
            const Outcome &outcome = results[frame * family_count + f];
            wrong[f] += outcome.correct ? 0 : 1;
            low = std::min(low, outcome.set);
            high = std::max(high, outcome.set);
          }
        }
        std::printf("  %8.2f", snr);
        for (size_t f = 0; f < family_count; f++)
          std::printf("  %9.5f", static_cast<double>(wrong[f]) / options.frames);
        std::printf("  %d-%d\n", low, high);
        std::fflush(stdout);
        outcomes.push_back(std::move(results));
        errors.push_back(wrong);
        if (low == cbm::kNumSets - 1) break;
      }

      // Pool the points at and above each family's own 1% point
      for (size_t f = 0; f < family_count; f++) {
        size_t first = outcomes.size();
        while (first > 0 && 100 * errors[first - 1][f] <= options.frames) first--;
        long correct = 0;
        for (size_t point = first; point < outcomes.size(); point++) {
          for (long frame = 0; frame < options.frames; frame++) {
            const Outcome &outcome = outcomes[point][frame * family_count + f];
            if (!outcome.correct) continue;
            correct++;
            for (int k = 0; k < 3; k++)
              if (outcome.metric[k] >= 0)
                pool[run][f][slot(outcome.set, k)].push_back(outcome.metric[k]);
          }
        }
        if (first == outcomes.size())
          std::printf("  %s: no point at or below 1%% BLER, no samples\n", families[f].name.c_str());
        else
          std::printf("  %s: %ld correct decodes from %.2f dB up%s\n", families[f].name.c_str(),
                      correct, config.snr[first],
                      first == 0 ? " (the range starts at or above the 1% point)" : "");
      }
      std::fflush(stdout);
    }
  }

  // Each code and list with enough samples gives a candidate, and the largest one is taken
  std::FILE *output = options.output.empty() ? nullptr : std::fopen(options.output.c_str(), "w");
  if (!options.output.empty() && !output) {
    std::fprintf(stderr, "cb_sweep: cannot write %s\n", options.output.c_str());
    return 2;
  }
  if (output) std::fprintf(output, "# FAMILY SET CLASS C1 C2 C3, written by cb_sweep calibrate\n");
  for (size_t f = 0; f < family_count; f++) {
    std::printf("calibrate: %s thresholds, largest 99.9%% point over codes and lists with at "
                "least %d correct decodes\n", families[f].name.c_str(), kMinCodeSamples);
    std::printf("  set class  runs  samples      C1     C2     C3\n");
    for (int s = 0; s < cbm::kNumSets; s++) {
      for (int c = 0; c < cbm::kNumClasses; c++) {
        int threshold[3] = {kDisabled, kDisabled, kDisabled};
        long samples = 0;
        int runs = 0;
        for (size_t run = 0; run < run_count; run++) {
          if (run_class[run] != c) continue;
          if (static_cast<int>(pool[run][f][slot(s, 0)].size()) < kMinCodeSamples) continue;
          runs++;
          samples += pool[run][f][slot(s, 0)].size();
          for (int k = 0; k < 3; k++) {
            Pool &values = pool[run][f][slot(s, k)];
            if (static_cast<int>(values.size()) < kMinCodeSamples) continue;
            std::sort(values.begin(), values.end());
            int value = std::min(kDisabled - 1, quantile_999(values));
            threshold[k] = threshold[k] == kDisabled ? value : std::max(threshold[k], value);
          }
        }
        if (threshold[0] == kDisabled && threshold[1] == kDisabled && threshold[2] == kDisabled)
          continue;
        std::printf("  %3d %5d  %4d  %7ld  %6d %6d %6d\n", s, c, runs, samples, threshold[0],
                    threshold[1], threshold[2]);
        if (output)
          std::fprintf(output, "%s %d %d %d %d %d\n", families[f].name.c_str(), s, c, threshold[0],
                       threshold[1], threshold[2]);
      }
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
  if (options.command == "study") return run_study(options);
  usage("unknown command " + options.command);
}
