#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>
#include <vector>

#include "ost_skew_arith.h"
#include "ost_skew_plant.h"

using namespace ost_skew;

namespace {

constexpr int kSlots = 16;
// cycles from the last word of a block to its result, and the correction latency
constexpr int kUpdateWords = 4096 + 12;
constexpr int kCaptureLog2 = 16;
constexpr uint16_t kClipLow = 0x000F;
constexpr uint16_t kClipHigh = 0xFFF0;

std::map<std::string, std::string> options;

double option(const char* name, double fallback) {
  auto it = options.find(name);
  return it == options.end() ? fallback : std::atof(it->second.c_str());
}

std::string option_text(const char* name, const char* fallback) {
  auto it = options.find(name);
  return it == options.end() ? fallback : it->second;
}

// the parameters that cancel each lane's mismatch to first order, slot means removed
ParamSet ideal_params(const Plant& plant) {
  std::array<std::array<double, kSlots>, kKinds> value{};
  for (int s = 0; s < kSlots; ++s) {
    const Lane& lane = plant.lane(s);
    const double relative = lane.bandwidth_ghz / kNominalBandwidthGhz - 1.0;
    value[0][s] = -(lane.gain - 1.0) * (1 << kGainFrac);
    value[1][s] = -(lane.skew_ps / kSamplePeriodPs +
                    relative * kSampleRateGhz / (2.0 * M_PI * kNominalBandwidthGhz)) *
                  (1 << kDelayFrac);
    value[2][s] = -relative * (1 << kBwFrac);
  }
  ParamSet ideal(kSlots);
  for (int k = 0; k < kKinds; ++k) {
    double mean = 0.0;
    for (int s = 0; s < kSlots; ++s) mean += value[k][s] / kSlots;
    for (int s = 0; s < kSlots; ++s)
      ideal.kind(k)[s] = static_cast<int16_t>(std::lround(value[k][s] - mean));
  }
  return ideal;
}

// rms distance to the ideal set, slot means removed, in ps for the delay and in parts per
// million for the gain and the bandwidth
std::array<double, kKinds> distance(const ParamSet& set, const ParamSet& ideal) {
  const double unit[kKinds] = {1e6 / (1 << kGainFrac), kSamplePeriodPs / (1 << kDelayFrac),
                               1e6 / (1 << kBwFrac)};
  std::array<double, kKinds> result{};
  for (int k = 0; k < kKinds; ++k) {
    double mean = 0.0;
    for (int s = 0; s < kSlots; ++s) mean += double(set.kind(k)[s]) / kSlots;
    double square = 0.0;
    for (int s = 0; s < kSlots; ++s) {
      const double e = set.kind(k)[s] - mean - ideal.kind(k)[s];
      square += e * e / kSlots;
    }
    result[k] = std::sqrt(square) * unit[k];
  }
  return result;
}

struct LoopReport {
  std::array<int, 7> codes{};
  int blocks = 0;
  bool converged = false;
  bool clamped = false;
  uint32_t converged_at = 0;
};

// plant -> correction -> block statistics -> update, with each new set committed at the first
// word after the update latency, which is also the next primer
class Loop {
 public:
  Loop(Plant& plant, const UpdateSettings& settings, int block_log2)
      : plant_(plant), settings_(settings), block_log2_(block_log2), live_(kSlots) {
    for (auto& w : input_) w.assign(kSlots, 0);
    plant_.word(input_[1].data(), &overrange_[1]);
    plant_.word(input_[2].data(), &overrange_[2]);
  }

  const ParamSet& live() const { return live_; }
  void set_live(const ParamSet& set) { live_ = set; }
  UpdateState& state() { return state_; }
  const LoopReport& report() const { return report_; }
  Code last_code() const { return last_code_; }
  void set_trace(FILE* file, const ParamSet* ideal) {
    trace_ = file;
    ideal_ = ideal;
  }

  void run(uint64_t words) {
    Config config;
    std::vector<uint16_t> out(kSlots);
    std::vector<int32_t> d(kSlots);
    std::vector<int32_t> e(kSlots);
    const uint32_t block_words = 1u << block_log2_;
    for (uint64_t w = 0; w < words; ++w) {
      input_[0].swap(input_[1]);
      input_[1].swap(input_[2]);
      overrange_[0] = overrange_[1];
      overrange_[1] = overrange_[2];
      plant_.word(input_[2].data(), &overrange_[2]);

      if (phase_ == Phase::Wait && wait_ == 0) {
        if (commit_) live_ = pending_;
        commit_ = false;
        phase_ = Phase::Primer;
      }
      correct_word(config, input_[0].data(), input_[1].data(), input_[2].data(), true, true, live_,
                   false, out.data(), d.data(), e.data());
      int clip = overrange_[1];
      for (int s = 0; s < kSlots; ++s)
        if (input_[1][s] <= kClipLow || input_[1][s] >= kClipHigh) clip |= 1 << s;

      switch (phase_) {
        case Phase::Primer:
          accumulator_.prime(config, block_log2_, out.data(), d.data(), e.data());
          phase_ = Phase::Accumulate;
          break;
        case Phase::Accumulate:
          accumulator_.add(out.data(), d.data(), e.data(), clip);
          if (accumulator_.stats().words == block_words) finish_block();
          break;
        case Phase::Wait:
          --wait_;
          break;
      }
    }
  }

 private:
  enum class Phase { Primer, Accumulate, Wait };

  void finish_block() {
    Config config;
    const UpdateResult result =
        update(config, accumulator_.stats(), block_log2_, live_, settings_, state_);
    last_code_ = result.code;
    ++report_.codes[static_cast<int>(result.code)];
    ++report_.blocks;
    if (result.converged_rise && report_.converged_at == 0) report_.converged_at = report_.blocks;
    report_.converged = state_.converged;
    report_.clamped = state_.clamped;
    if (result.code == Code::Updated || result.code == Code::Narrowband) {
      pending_ = result.next;
      commit_ = true;
    }
    if (trace_ != nullptr && ideal_ != nullptr) {
      const auto error = distance(commit_ ? pending_ : live_, *ideal_);
      std::fprintf(trace_, "block=%d code=%d gain_ppm=%.3f delay_ps=%.5f bw_ppm=%.2f step=%d\n",
                   report_.blocks, static_cast<int>(result.code), error[0], error[1], error[2],
                   static_cast<int>(result.trace.largest_step));
    }
    phase_ = Phase::Wait;
    wait_ = kUpdateWords;
  }

  Plant& plant_;
  UpdateSettings settings_;
  int block_log2_;
  ParamSet live_;
  ParamSet pending_;
  bool commit_ = false;
  UpdateState state_;
  BlockAccumulator accumulator_;
  Phase phase_ = Phase::Primer;
  uint32_t wait_ = 0;
  std::array<std::vector<uint16_t>, 3> input_;
  std::array<int, 3> overrange_{};
  LoopReport report_;
  Code last_code_ = Code::None;
  FILE* trace_ = nullptr;
  const ParamSet* ideal_ = nullptr;
};

UpdateSettings settings_from_options() {
  UpdateSettings settings;
  settings.mu_acq = static_cast<uint32_t>(option("mu_acq", settings.mu_acq));
  settings.mu_track = static_cast<uint32_t>(option("mu_track", settings.mu_track));
  settings.mu_bw = static_cast<uint32_t>(option("mu_bw", settings.mu_bw));
  settings.acq_blocks = static_cast<uint32_t>(option("acq_blocks", settings.acq_blocks));
  settings.lim_narrow = static_cast<uint32_t>(option("lim_narrow", settings.lim_narrow));
  settings.lim_regular = static_cast<uint32_t>(option("lim_regular", settings.lim_regular));
  settings.lim_locked = static_cast<uint32_t>(option("lim_locked", settings.lim_locked));
  settings.lim_activity = static_cast<uint32_t>(option("lim_activity", settings.lim_activity));
  settings.lim_clip = static_cast<uint32_t>(option("lim_clip", settings.lim_clip));
  settings.lim_converged = static_cast<uint32_t>(option("lim_converged", settings.lim_converged));
  settings.conv_blocks = static_cast<uint32_t>(option("conv_blocks", settings.conv_blocks));
  return settings;
}

// the acceptance plant: skews within +/-1 ps, bandwidths within +/-3% and gains within +/-0.2%
void random_plant(Plant& plant, Random& random) {
  for (int s = 0; s < kSlots; ++s) {
    Lane lane;
    lane.skew_ps = option("skew", 1.0) * (2.0 * random.uniform() - 1.0);
    lane.bandwidth_ghz =
        kNominalBandwidthGhz * (1.0 + option("bw", 0.03) * (2.0 * random.uniform() - 1.0));
    lane.gain = 1.0 + option("gain", 0.002) * (2.0 * random.uniform() - 1.0);
    plant.set_lane(s, lane);
  }
}

// one slot-frequency pattern of one kind at the acceptance extremes
void pattern_plant(Plant& plant, int kind, int nu) {
  for (int s = 0; s < kSlots; ++s) {
    const double c = std::cos(2.0 * M_PI * nu * s / kSlots + 0.3);
    Lane lane;
    if (kind == 0) lane.gain = 1.0 + 0.002 * c;
    if (kind == 1) lane.skew_ps = 1.0 * c;
    if (kind == 2) lane.bandwidth_ghz = kNominalBandwidthGhz * (1.0 + 0.03 * c);
    plant.set_lane(s, lane);
  }
}

double multitone_rms() { return dbfs_amplitude(-12.0) / std::sqrt(2.0); }

std::vector<Tone> input_tones(const std::string& name, double frequency, Random& random) {
  const double rms = multitone_rms();
  const int count = static_cast<int>(option("tones", 32));
  if (name == "acceptance") return make_multitone(0.02, 0.4, rms, count, random);
  if (name == "flat05_45") return make_multitone(0.05, 0.45, rms, count, random);
  if (name == "flat10_40") return make_multitone(0.1, 0.4, rms, count, random);
  if (name == "comb")
    return make_noise(option("low", 0.02), option("high", 0.4), rms,
                      static_cast<int>(option("comb_tones", 256)), random);
  if (name == "two_tones") return {{0.1 + 1.3e-4, rms, 0.3}, {0.4 - 2.1e-4, rms, 1.1}};
  if (name == "tone") return {{frequency, dbfs_amplitude(-6.0), 0.7}};
  if (name == "noise") return {};
  std::fprintf(stderr, "unknown input %s\n", name.c_str());
  std::exit(2);
}

// The noise input is band-limited Gaussian noise at -12 dBFS rms alone. Under a tone it lies the
// given number of dB below a tone at -3 dBFS instead, because a tone 20 dB above noise at -12 dBFS
// would clip.
void set_input(Plant& plant, const std::string& name, double frequency, Random& random) {
  plant.set_tones(input_tones(name, frequency, random));
  plant.set_band_noise(0.0, 0.0, 0.0);
  if (name != "noise") return;
  const double tone = option("tone", 0.0);
  double rms = multitone_rms();
  if (tone > 0.0) {
    const double amplitude = dbfs_amplitude(option("tone_dbfs", -3.0));
    plant.set_tones({{tone, amplitude, 0.9}});
    rms = amplitude / std::sqrt(2.0) * std::pow(10.0, -option("above", 20.0) / 20.0);
  }
  plant.set_band_noise(option("low", 0.02), option("high", 0.4), rms);
}

// captures: coherent sines near -1 dBFS at 0.05, 0.15, 0.25 and 0.35 fs through the plant
const double kCaptureTargets[] = {0.05, 0.15, 0.25, 0.35};

int capture_bin(double target) {
  return static_cast<int>(std::lround(target * (1 << kCaptureLog2))) | 1;
}

std::vector<uint16_t> capture(Plant& plant, const ParamSet& set, int bin, bool corrected) {
  const int samples = 1 << kCaptureLog2;
  const int words = samples / kSlots;
  plant.set_offset(0.0);
  plant.set_inl_format(false);
  plant.set_band_noise(0.0, 0.0, 0.0);
  plant.set_tones({{double(bin) / samples, dbfs_amplitude(-1.0), 0.4}});
  plant.restart(0);
  std::vector<std::vector<uint16_t>> input(words + 2, std::vector<uint16_t>(kSlots));
  for (auto& word : input) plant.word(word.data(), nullptr);
  std::vector<uint16_t> out(samples);
  std::vector<int32_t> d(kSlots);
  std::vector<int32_t> e(kSlots);
  Config config;
  for (int w = 0; w < words; ++w)
    correct_word(config, input[w].data(), input[w + 1].data(), input[w + 2].data(), true, true,
                 set, !corrected, &out[w * kSlots], d.data(), e.data());
  return out;
}

// largest spur at k fs/16 +/- fin against the sine, by a DFT at those bins only
double largest_spur(const std::vector<uint16_t>& data, int bin) {
  const int size = static_cast<int>(data.size());
  double mean = 0.0;
  for (uint16_t v : data) mean += v / 16.0;
  mean /= size;
  auto power = [&](int k) {
    double re = 0.0;
    double im = 0.0;
    for (int n = 0; n < size; ++n) {
      const double phase = 2.0 * M_PI * (static_cast<int64_t>(k) * n % size) / size;
      const double v = data[n] / 16.0 - mean;
      re += v * std::cos(phase);
      im -= v * std::sin(phase);
    }
    return re * re + im * im;
  };
  const double carrier = power(bin);
  double worst = -300.0;
  for (int k = 1; k < kSlots; ++k) {
    for (int image : {k * size / kSlots - bin, k * size / kSlots + bin}) {
      int folded = ((image % size) + size) % size;
      folded = std::min(folded, size - folded);
      if (folded == bin) continue;
      worst = std::max(worst, 10.0 * std::log10(power(folded) / carrier + 1e-30));
    }
  }
  return worst;
}

double worst_spur(Plant& plant, const ParamSet& set, bool corrected) {
  double worst = -300.0;
  for (double target : kCaptureTargets) {
    const int bin = capture_bin(target);
    worst = std::max(worst, largest_spur(capture(plant, set, bin, corrected), bin));
  }
  return worst;
}

void write_captures(Plant& plant, const ParamSet& set, const std::string& folder) {
  for (double target : kCaptureTargets) {
    const int bin = capture_bin(target);
    for (int corrected = 0; corrected < 2; ++corrected) {
      const std::vector<uint16_t> data = capture(plant, set, bin, corrected != 0);
      char name[512];
      std::snprintf(name, sizeof name, "%s/capture_%d_%s.u16", folder.c_str(), bin,
                    corrected ? "on" : "off");
      FILE* file = std::fopen(name, "wb");
      if (file == nullptr) {
        std::fprintf(stderr, "cannot write %s\n", name);
        std::exit(2);
      }
      std::fwrite(data.data(), sizeof(uint16_t), data.size(), file);
      std::fclose(file);
    }
  }
}

double locked_fraction(const LoopReport& r) {
  return r.blocks > 0 ? double(r.codes[static_cast<int>(Code::Locked)]) / r.blocks : 0.0;
}

// any parameter at its programmed clamp
bool at_clamp(const ParamSet& set, const UpdateSettings& settings) {
  const uint32_t limit[kKinds] = {settings.clamp_gain, settings.clamp_delay, settings.clamp_bw};
  for (int k = 0; k < kKinds; ++k)
    for (int16_t value : set.kind(k))
      if (std::abs(int32_t(value)) >= int32_t(limit[k])) return true;
  return false;
}

void print_report(const char* label, const Loop& loop, const ParamSet& ideal) {
  const auto error = distance(loop.live(), ideal);
  const LoopReport& r = loop.report();
  std::printf("%s blocks=%d updated=%d narrowband=%d clipping=%d low_activity=%d locked=%d "
              "converged=%d converged_at=%u clamped=%d gain_ppm=%.3f delay_ps=%.5f bw_ppm=%.2f\n",
              label, r.blocks, r.codes[1], r.codes[2], r.codes[4], r.codes[5], r.codes[6],
              r.converged ? 1 : 0, r.converged_at, r.clamped ? 1 : 0, error[0], error[1],
              error[2]);
  std::printf("  locked_fraction=%.4f\n", locked_fraction(r));
}

uint64_t words_option(const char* name, int log2_default) {
  return uint64_t{1} << static_cast<int>(option(name, log2_default));
}

// the cases of skew-study: name, mode, options
void print_cases() {
  const char* kinds[] = {"gain", "delay", "bw"};
  for (int kind = 0; kind < kKinds; ++kind)
    for (int nu = 1; nu <= kSlots / 2; ++nu)
      std::printf("pattern_%s_%d adapt plant=pattern kind=%d nu=%d words_log2=26 converge=1\n",
                  kinds[kind], nu, kind, nu);
  for (int seed = 101; seed <= 104; ++seed)
    std::printf("mixed_%d adapt seed=%d words_log2=26 converge=1\n", seed, seed);
  std::printf("bandwidth_alone adapt seed=105 skew=0 gain=0 words_log2=26 converge=1\n");

  const char* inputs[] = {"flat05_45", "flat10_40", "two_tones"};
  for (const char* input : inputs) {
    std::printf("adapt_%s adapt input=%s\n", input, input);
    std::printf("hold_%s hold input=%s\n", input, input);
  }
  // band-limited Gaussian noise, from the identity and after convergence on the multitone
  const char* bands[][3] = {{"02_40", "0.02", "0.4"}, {"02_20", "0.02", "0.2"},
                            {"20_45", "0.2", "0.45"}, {"05_45", "0.05", "0.45"},
                            {"10_40", "0.1", "0.4"}};
  for (const auto& band : bands) {
    const bool acceptance = std::strcmp(band[0], "02_40") == 0;
    std::printf("noise%s adapt input=noise low=%s high=%s broadband=1 %s\n", band[0], band[1],
                band[2], acceptance ? "words_log2=26 converge=1" : "words_log2=24");
    std::printf("hold_noise%s hold input=noise low=%s high=%s broadband=1\n", band[0], band[1],
                band[2]);
  }
  // under a tone 20 dB above it at 0.1371 fs, 0.012 fs from the nearest multiple of fs/32
  std::printf("noise02_40_under_tone adapt input=noise tone=0.1371 above=20 words_log2=24 "
              "broadband=1\n");
  std::printf("hold_noise02_40_under_tone hold input=noise tone=0.1371 above=20 broadband=1\n");
  // the former noise input, a comb of 256 random tones without a guard
  std::printf("comb256_02_40 adapt input=comb low=0.02 high=0.4 words_log2=24\n");
  const char* tones[] = {"0.03", "0.07", "0.11", "0.17", "0.23", "0.29", "0.33", "0.37", "0.41",
                         "0.45"};
  for (const char* tone : tones) {
    std::printf("adapt_tone_%s adapt input=tone frequency=%s\n", tone, tone);
    std::printf("hold_tone_%s hold input=tone frequency=%s\n", tone, tone);
  }

  std::printf("low_frequency_sine hold input=tone frequency=0.05 expect=narrowband\n");
  const char* locked[] = {"0.0625", "0.125", "0.5"};
  for (const char* f : locked) {
    std::printf("locked_%s hold input=locked frequency=%s expect=locked\n", f, f);
    std::printf("locked_%s_under hold input=locked frequency=%s below=27 expect=locked\n", f, f);
  }
  std::printf("small_amplitude hold input=small expect=low_activity\n");
  std::printf("dc hold input=dc expect=low_activity\n");
  std::printf("overdriven hold input=overdriven expect=clipping\n");
}

bool check(bool condition, const char* what) {
  if (!condition) std::printf("  failed: %s\n", what);
  return condition;
}

// unlocked broadband input: converged or held, no clamp, and few blocks taken as locked
bool check_broadband(const Loop& loop, const UpdateSettings& settings) {
  const LoopReport& r = loop.report();
  bool pass = check(r.converged || loop.last_code() != Code::Updated, "converged or held");
  pass &= check(!r.clamped && !at_clamp(loop.live(), settings), "no parameter at a clamp");
  pass &= check(locked_fraction(r) < 0.01, "fewer than 1 in 100 blocks LOCKED");
  return pass;
}

}  // namespace

int main(int argc, char** argv) {
  if (argc < 2) {
    std::fprintf(stderr, "usage: ost_skew_study cases|margin|adapt|hold [key=value ...]\n");
    return 2;
  }
  const std::string mode = argv[1];
  if (mode == "cases") {
    print_cases();
    return 0;
  }
  for (int i = 2; i < argc; ++i) {
    const char* equal = std::strchr(argv[i], '=');
    if (equal == nullptr) {
      std::fprintf(stderr, "bad option %s\n", argv[i]);
      return 2;
    }
    options[std::string(argv[i], static_cast<size_t>(equal - argv[i]))] = equal + 1;
  }
  const uint64_t seed = static_cast<uint64_t>(option("seed", 1));
  const int block_log2 = static_cast<int>(option("block_log2", 16));
  const double limit = option("limit", -60.0);
  const UpdateSettings settings = settings_from_options();
  Random random(seed * 7919 + 17);
  Plant plant(kSlots);
  plant.seed(seed);
  plant.set_noise(option("noise", 0.5));

  const std::string plant_kind = option_text("plant", "random");
  if (plant_kind == "random")
    random_plant(plant, random);
  else if (plant_kind == "pattern")
    pattern_plant(plant, static_cast<int>(option("kind", 1)), static_cast<int>(option("nu", 1)));
  const ParamSet ideal = ideal_params(plant);
  const std::string input = option_text("input", "acceptance");
  const double frequency = option("frequency", 0.1);
  const bool broadband = option("broadband", 0) != 0;
  const std::vector<Tone> acceptance = input_tones("acceptance", 0.0, random);
  bool pass = true;

  // margin: adapt from the identity on the multitone or on noise from 0.02 to 0.4 fs, then write
  // the captures
  if (mode == "margin") {
    if (input == "noise") {
      set_input(plant, input, frequency, random);
    } else if (input == "acceptance" || input == "multitone") {
      plant.set_tones(acceptance);
    } else {
      std::fprintf(stderr, "margin input must be multitone or noise\n");
      return 2;
    }
    Loop loop(plant, settings, block_log2);
    if (option("trace", 0) != 0) loop.set_trace(stdout, &ideal);
    loop.run(words_option("words_log2", 26));
    print_report(("margin seed=" + std::to_string(seed)).c_str(), loop, ideal);
    write_captures(plant, loop.live(), option_text("folder", "."));
    return 0;
  }

  // adapt: from the identity on one input; converge to the spur limit, or never end worse than
  // with correction off
  if (mode == "adapt") {
    if (input == "acceptance")
      plant.set_tones(acceptance);
    else
      set_input(plant, input, frequency, random);
    Loop loop(plant, settings, block_log2);
    if (option("trace", 0) != 0) loop.set_trace(stdout, &ideal);
    loop.run(words_option("words_log2", 23));
    print_report("adapt", loop, ideal);
    const double off = worst_spur(plant, ParamSet(kSlots), false);
    const double on = worst_spur(plant, loop.live(), true);
    std::printf("  spur_on=%.1f spur_off=%.1f\n", on, off);
    if (option("converge", 0) != 0)
      pass = check(on <= limit, "largest spur within the limit");
    else if (broadband)
      pass = check(on <= off, "largest spur at or below the level with correction off");
    else
      pass = check(on <= off + 0.5, "largest spur no worse than with correction off");
    if (broadband) pass &= check_broadband(loop, settings);
    std::printf("%s adapt %s\n", pass ? "PASS" : "FAIL", option_text("name", "").c_str());
    return pass ? 0 : 1;
  }

  // hold: converge on the acceptance input, then change the input and run on
  if (mode == "hold") {
    plant.set_tones(acceptance);
    Loop loop(plant, settings, block_log2);
    loop.run(words_option("converge_log2", 26));
    print_report("converged", loop, ideal);

    std::vector<Tone> tones;
    const double rms = multitone_rms();
    if (input == "locked") {
      // alone at -12 dBFS, or under the acceptance input at a level relative to its rms
      const double below = option("below", 0.0);
      if (below > 0.0) {
        tones = acceptance;
        tones.push_back({frequency, rms * std::sqrt(2.0) * std::pow(10.0, -below / 20.0), 0.5});
      } else {
        tones = {{frequency, dbfs_amplitude(-12.0), 0.5}};
      }
    } else if (input == "small") {
      tones = {{0.1234, option("amplitude", 4.0), 0.2}};
    } else if (input == "dc") {
      plant.set_offset(option("offset", 300.0));
    } else if (input == "overdriven") {
      plant.set_inl_format(true);
      tones = {{0.0731, dbfs_amplitude(1.0), 0.2}};
    } else if (input != "noise") {
      tones = input_tones(input, frequency, random);
    }
    plant.set_tones(tones);
    if (input == "noise") set_input(plant, input, frequency, random);
    plant.restart(0);
    Loop after(plant, settings, block_log2);
    after.set_live(loop.live());
    after.state() = loop.state();
    after.run(words_option("hold_log2", 23));
    print_report(("after " + input).c_str(), after, ideal);

    const ParamSet& before = loop.live();
    const LoopReport& r = after.report();
    const std::string expect = option_text("expect", "spur");
    if (expect == "spur") {
      // any codes, but the limit must still be met
    } else if (expect == "narrowband") {
      pass &= check(r.codes[2] == r.blocks, "every block NARROWBAND");
      pass &= check(after.live().gain == before.gain && after.live().bw == before.bw,
                    "gain and bandwidth unchanged");
    } else {
      const int code = expect == "locked" ? 6 : (expect == "low_activity" ? 5 : 4);
      pass &= check(r.blocks > 0 && r.codes[code] == r.blocks, "every block held with its code");
      pass &= check(after.live() == before, "parameters unchanged bit for bit");
    }
    const double on = worst_spur(plant, after.live(), true);
    const double at_convergence = worst_spur(plant, before, true);
    std::printf("  spur_converged=%.1f spur_after=%.1f\n", at_convergence, on);
    pass &= check(on <= limit, "largest spur within the limit after the change");
    if (broadband) pass &= check_broadband(after, settings);
    std::printf("%s hold %s\n", pass ? "PASS" : "FAIL", option_text("name", "").c_str());
    return pass ? 0 : 1;
  }

  std::fprintf(stderr, "unknown mode %s\n", mode.c_str());
  return 2;
}
