#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "ost_model.h"
#include "ost_plant.h"

namespace {

using Histogram = std::array<uint32_t, ost::kCodes>;
using Table = std::array<uint16_t, ost::kCodes>;

struct Options {
  int plant = 1;
  int record_log2 = 32;
  std::string input = "uniform";
  std::string prefix = "margin";
  int lfsr_seed = 0xACE1;
  double low = 50.0;
  double high = 4045.0;
  double noise = 0.5;
  int tone_bin = 6007;
  double tone_amplitude = 1950.0;
  bool round_reference = false;
};

constexpr int kCaptureWords = 4096;
constexpr int kGapWords = 2048 + 12000;

void usage() {
  std::fprintf(stderr,
               "usage: ost_margin [--plant N] [--record-log2 L] [--input uniform|uniform-probabilities|"
               "comb|comb-fast] [--prefix P] [--lfsr-seed S] [--reference record|round]\n");
  std::exit(2);
}

Options parse(int argc, char** argv) {
  Options options;
  for (int i = 1; i < argc; ++i) {
    const std::string name = argv[i];
    if (i + 1 >= argc) usage();
    const std::string value = argv[++i];
    if (name == "--plant")
      options.plant = std::atoi(value.c_str());
    else if (name == "--record-log2")
      options.record_log2 = std::atoi(value.c_str());
    else if (name == "--input")
      options.input = value;
    else if (name == "--prefix")
      options.prefix = value;
    else if (name == "--lfsr-seed")
      options.lfsr_seed = std::atoi(value.c_str());
    else if (name == "--reference" && (value == "record" || value == "round"))
      options.round_reference = value == "round";
    else
      usage();
  }
  if (options.input != "uniform" && options.input != "uniform-probabilities" &&
      options.input != "comb" && options.input != "comb-fast")
    usage();
  if (options.round_reference && options.input != "uniform-probabilities") usage();
  if (options.record_log2 < 10 || options.record_log2 > 32) usage();
  return options;
}

// the plant of the spurs test: seeded as the testbench seeds it
void build_plant(ost::Plant& plant, const Options& options) {
  plant.reset(static_cast<uint64_t>(options.plant) * 0x100000001B3ull + 7);
  for (int lane = 0; lane < ost::kLanes; ++lane) plant.set_random_inl(lane, 3.0, true);
  plant.set_noise(options.noise);
}

void set_input(ost::Plant& plant, const Options& options) {
  ost::Signal signal;
  if (options.input == "comb") {
    const double slow = std::round(16.37e9 / std::ldexp(1.0, options.record_log2 + 4)) * 1e-9;
    signal.kind = ost::kSignalComb;
    signal.center = 2047.5;
    signal.combs.push_back(ost::make_comb(slow, 8, 1998.0));
    signal.combs.push_back(ost::make_comb(0.02995, 8, 2.0));
  } else if (options.input == "comb-fast") {
    signal.kind = ost::kSignalComb;
    signal.center = 2047.5;
    signal.combs.push_back(ost::make_comb(0.029950123, 8, 2000.0));
  } else {
    signal.kind = ost::kSignalUniform;
    signal.low = options.low;
    signal.high = options.high;
  }
  plant.set_signal(signal);
}

void set_tone(ost::Plant& plant, const Options& options, double phase) {
  ost::Signal signal;
  signal.kind = ost::kSignalSine;
  signal.center = 2047.5;
  signal.amplitude = options.tone_amplitude;
  signal.frequency = static_cast<double>(options.tone_bin) / (kCaptureWords * ost::kLanes);
  signal.phase = phase;
  plant.set_signal(signal);
}

void capture(ost::Plant& plant, const std::vector<Table>& tables, const std::string& path) {
  FILE* file = std::fopen(path.c_str(), "w");
  if (!file) {
    std::perror(path.c_str());
    std::exit(1);
  }
  for (int word = 0; word < kCaptureWords; ++word) {
    plant.step();
    for (int lane = 0; lane < ost::kLanes; ++lane)
      std::fprintf(file, "%u%c", tables[lane][plant.code(lane)],
                   lane == ost::kLanes - 1 ? '\n' : ' ');
  }
  std::fclose(file);
}

// reference lanes of a record, counted over whole LFSR periods and the rest
std::array<uint64_t, ost::kLanes> reference_counts(uint64_t words, uint16_t seed) {
  std::array<uint64_t, ost::kLanes> period{};
  std::array<uint64_t, ost::kLanes> rest{};
  const uint64_t length = 65535;
  const uint64_t periods = words / length;
  const uint64_t remainder = words % length;
  uint16_t state = seed;
  for (uint64_t n = 0; n < length; ++n) {
    ++period[state & (ost::kLanes - 1)];
    if (n < remainder) ++rest[state & (ost::kLanes - 1)];
    state = ost::lfsr_next(state);
  }
  std::array<uint64_t, ost::kLanes> counts{};
  for (int lane = 0; lane < ost::kLanes; ++lane) counts[lane] = periods * period[lane] + rest[lane];
  return counts;
}

// code probabilities of a sub-ADC for a uniform input over [low, high] with Gaussian noise
std::vector<double> code_probabilities(const ost::SubAdc& adc, const Options& options) {
  const double sigma = options.noise;
  auto integral = [](double z) {
    const double cdf = 0.5 * std::erfc(-z / std::sqrt(2.0));
    return z * cdf + std::exp(-0.5 * z * z) / std::sqrt(2.0 * M_PI);
  };
  auto below = [&](double level) {
    return sigma * (integral((level - options.low) / sigma) - integral((level - options.high) / sigma)) /
           (options.high - options.low);
  };
  std::vector<double> probability(ost::kCodes, 0.0);
  double previous = 0.0;
  for (int code = 0; code < ost::kCodes; ++code) {
    const double next = code + 1 < ost::kCodes ? below(adc.level[code + 1]) : 1.0;
    probability[code] = std::max(next - previous, 0.0);
    previous = next;
  }
  return probability;
}

// counts of `trials` draws over the codes, by conditional binomials
void add_multinomial(Histogram& histogram, uint64_t trials, const std::vector<double>& probability,
                     std::mt19937_64& generator) {
  double left = 1.0;
  for (int code = 0; code < ost::kCodes && trials > 0; ++code) {
    const double p = left > 0.0 ? std::min(1.0, probability[code] / left) : 1.0;
    uint64_t count = trials;
    if (p < 1.0) {
      std::binomial_distribution<uint64_t> draw(trials, p);
      count = draw(generator);
    }
    histogram[code] += static_cast<uint32_t>(count);
    trials -= count;
    left -= probability[code];
  }
}

void sampled_record(ost::Plant& plant, int target, const Options& options, Histogram& target_histogram,
                    Histogram& reference_histogram) {
  const uint64_t words = uint64_t{1} << options.record_log2;
  uint16_t state = static_cast<uint16_t>(options.lfsr_seed);
  for (uint64_t n = 0; n < words; ++n) {
    plant.step();
    ++target_histogram[plant.code(target)];
    ++reference_histogram[plant.code(state & (ost::kLanes - 1))];
    state = ost::lfsr_next(state);
  }
  for (int n = 0; n < kGapWords; ++n) plant.step();
}

// Words whose reference is the target itself put the same sample into both histograms, so that
// share is drawn once and added to both.
void drawn_record(const std::vector<std::vector<double>>& probability, int target,
                  const Options& options, std::mt19937_64& generator, Histogram& target_histogram,
                  Histogram& reference_histogram) {
  const uint64_t words = uint64_t{1} << options.record_log2;
  const auto counts = reference_counts(words, static_cast<uint16_t>(options.lfsr_seed));
  Histogram shared{};
  add_multinomial(shared, counts[target], probability[target], generator);
  add_multinomial(target_histogram, words - counts[target], probability[target], generator);
  for (int lane = 0; lane < ost::kLanes; ++lane)
    if (lane != target)
      add_multinomial(reference_histogram, counts[lane], probability[lane], generator);
  for (int code = 0; code < ost::kCodes; ++code) {
    target_histogram[code] += shared[code];
    reference_histogram[code] += shared[code];
  }
}

// A design alternative: one reference histogram for the whole round, drawn from the mixture that
// the LFSR gives, so that its sampling error is common to every sub-ADC.
void round_reference(const std::vector<std::vector<double>>& probability, const Options& options,
                     std::mt19937_64& generator, Histogram& reference_histogram) {
  const uint64_t words = uint64_t{1} << options.record_log2;
  const auto counts = reference_counts(words, static_cast<uint16_t>(options.lfsr_seed));
  for (int lane = 0; lane < ost::kLanes; ++lane)
    add_multinomial(reference_histogram, counts[lane], probability[lane], generator);
}

}  // namespace

int main(int argc, char** argv) {
  const Options options = parse(argc, argv);
  ost::Plant plant;
  build_plant(plant, options);
  std::mt19937_64 generator(0x9E3779B97F4A7C15ull ^ static_cast<uint64_t>(options.plant));
  std::uniform_real_distribution<double> phase(0.0, 2.0 * M_PI);

  std::vector<Table> tables(ost::kLanes);
  for (Table& table : tables)
    for (int code = 0; code < ost::kCodes; ++code) table[code] = static_cast<uint16_t>(16 * code);

  set_tone(plant, options, phase(generator));
  capture(plant, tables, options.prefix + ".before.txt");

  std::vector<std::vector<double>> probability;
  if (options.input == "uniform-probabilities")
    for (int lane = 0; lane < ost::kLanes; ++lane)
      probability.push_back(code_probabilities(plant.adc(lane), options));

  // one round, each calibration from identity tables as in the first round after reset
  set_input(plant, options);
  std::vector<Table> built = tables;
  int refused = 0;
  Histogram shared_reference{};
  if (options.round_reference) round_reference(probability, options, generator, shared_reference);
  for (int target = 0; target < ost::kLanes; ++target) {
    Histogram target_histogram{};
    Histogram reference_histogram{};
    if (options.round_reference) {
      add_multinomial(target_histogram, uint64_t{1} << options.record_log2, probability[target],
                      generator);
      reference_histogram = shared_reference;
    } else if (options.input == "uniform-probabilities")
      drawn_record(probability, target, options, generator, target_histogram, reference_histogram);
    else
      sampled_record(plant, target, options, target_histogram, reference_histogram);

    ost::Model model;
    model.limits().inl = 0xFFFF;
    uint64_t total = 0;
    for (int code = 0; code < ost::kCodes; ++code) {
      model.set_hist(0, code, target_histogram[code]);
      model.set_hist(1, code, reference_histogram[code]);
      total += target_histogram[code];
    }
    model.set_counts(total, 0);
    const int result = model.solve_loaded(target);
    std::printf("plant %d lane %d: result %d, span %d to %d\n", options.plant, target, result,
                model.stats().k_lo, model.stats().k_hi);
    if (result != ost::kResultOk) {
      ++refused;
      continue;
    }
    for (int code = 0; code < ost::kCodes; ++code)
      built[target][code] = static_cast<uint16_t>(model.built_entry(code));
  }

  set_tone(plant, options, phase(generator));
  capture(plant, built, options.prefix + ".after.txt");
  std::printf("plant %d: %d of %d calibrations refused\n", options.plant, refused, ost::kLanes);
  return refused == 0 ? 0 : 1;
}
