// reference side of the update bench: block statistics, the live set and update() of the model
#include <cmath>
#include <cstdint>
#include <random>

#include "../../model/ost_skew_arith.h"
#include "../../model/ost_skew_plant.h"

namespace {

using ost_skew::BlockStats;
using ost_skew::Config;
using ost_skew::ParamSet;
using ost_skew::UpdateResult;
using ost_skew::UpdateSettings;
using ost_skew::UpdateState;

struct Bench {
  Config config;
  BlockStats stats;
  ParamSet live{16};
  UpdateSettings settings;
  UpdateState state;
  UpdateState proposed;
  UpdateResult result;
  std::mt19937_64 random{1};
};

Bench bench;

int64_t draw(int64_t low, int64_t high) {
  return std::uniform_int_distribution<int64_t>(low, high)(bench.random);
}

}  // namespace

extern "C" {

void model_configure(int slots, int seed) {
  bench.config.slots = slots;
  bench.config.half_taps = slots < 16 ? 2 : 8;
  bench.live = ParamSet(slots);
  bench.stats = BlockStats{};
  bench.settings = UpdateSettings{};
  bench.state = UpdateState{};
  bench.random.seed(static_cast<uint64_t>(seed));
}

// statistics of one block: 0 r0, 1 r1, 2 r2, 3 S, 4 P (index the slot), 5 Q (index k), 6 C, 7 W
void model_set_stat(int kind, int index, long long value) {
  BlockStats& s = bench.stats;
  switch (kind) {
    case 0:
    case 1:
    case 2:
      s.lag[kind][index] = value;
      break;
    case 3:
      s.sum[index] = value;
      break;
    case 4:
      s.parity[index] = value;
      break;
    case 5:
      s.sens[index] = value;
      break;
    case 6:
      s.clip = static_cast<uint32_t>(value);
      break;
    default:
      s.words = static_cast<uint32_t>(value);
      break;
  }
}

long long model_get_stat(int kind, int index) {
  const BlockStats& s = bench.stats;
  switch (kind) {
    case 0:
    case 1:
    case 2:
      return s.lag[kind][index];
    case 3:
      return s.sum[index];
    case 4:
      return s.parity[index];
    case 5:
      return s.sens[index];
    case 6:
      return s.clip;
    default:
      return s.words;
  }
}

// Random statistics of a plausible block of 2^block_log2 words: a common power with a small
// per-slot spread, lag products below it, slot sums near zero. spread is in units of 2^-16 of the
// power and lock in whole LSB of slot mean.
void model_random_stats(int block_log2, int power, int spread, int lock, int clip) {
  BlockStats& s = bench.stats;
  const int slots = bench.config.slots;
  const int64_t words = int64_t{1} << block_log2;
  s = BlockStats{};
  for (int slot = 0; slot < slots; ++slot) {
    const int64_t slot_power = power + draw(-spread, spread) * power / 65536;
    const int64_t mean = draw(-lock, lock);
    s.sum[slot] = mean * words + draw(-8, 8) * (int64_t{1} << (block_log2 / 2));
    s.parity[slot] = draw(-lock, lock) * words + draw(-8, 8) * (int64_t{1} << (block_log2 / 2));
    s.lag[0][slot] = slot_power * words + mean * mean * words;
    s.lag[1][slot] = (slot_power * (45000 + draw(-spread, spread)) / 65536) * words;
    s.lag[2][slot] = (slot_power * (20000 + draw(-spread, spread)) / 65536) * words;
  }
  for (int k = 0; k < ost_skew::kSensKinds; ++k) {
    s.sens[k] = draw(-power, power) * (words / 8) * 2;
  }
  s.clip = static_cast<uint32_t>(std::min<int64_t>(clip, 16 * words));
  s.words = static_cast<uint32_t>(words);
}

// Statistics of a block measured on the plant through the correction with the live set. Inputs:
// 0 the acceptance multitone, 1 a sine at 0.05 fs, 2 a tone locked at fs/8 under the multitone,
// 3 a small sine, 4 an overdriven sine, 5 two equal tones at 0.1 and 0.4 fs.
void model_plant_stats(int input, int seed, int block_log2) {
  using namespace ost_skew;
  const int slots = bench.config.slots;
  Random random(static_cast<uint64_t>(seed) * 7919 + 3);
  Plant plant(slots);
  plant.seed(static_cast<uint64_t>(seed));
  for (int s = 0; s < slots; ++s) {
    Lane lane;
    lane.skew_ps = (2.0 * random.uniform() - 1.0);
    lane.bandwidth_ghz = kNominalBandwidthGhz * (1.0 + 0.03 * (2.0 * random.uniform() - 1.0));
    lane.gain = 1.0 + 0.002 * (2.0 * random.uniform() - 1.0);
    plant.set_lane(s, lane);
  }
  plant.set_noise(0.5);
  const double rms = dbfs_amplitude(-12.0) / std::sqrt(2.0);
  std::vector<Tone> tones;
  switch (input) {
    case 1:
      tones.push_back({0.05 + 0.001 * random.uniform(), dbfs_amplitude(-1.0), 1.0});
      break;
    case 2:
      tones = make_multitone(0.02, 0.4, rms, 32, random);
      tones.push_back({0.125, 60.0, 0.3});
      break;
    case 3:
      tones.push_back({0.1 + 0.01 * random.uniform(), 3.0, 0.0});
      break;
    case 4:
      tones.push_back({0.07 + 0.01 * random.uniform(), dbfs_amplitude(3.0), 0.5});
      break;
    case 5:
      tones.push_back({0.1, dbfs_amplitude(-7.0), 0.2});
      tones.push_back({0.4, dbfs_amplitude(-7.0), 1.3});
      break;
    default:
      tones = make_multitone(0.02, 0.4, rms, 32, random);
      break;
  }
  plant.set_tones(tones);
  plant.restart(static_cast<uint64_t>(random.next() & 0xFFFF));

  const int words = (1 << block_log2) + 1;
  std::vector<std::vector<uint16_t>> input_words(words + 1, std::vector<uint16_t>(slots));
  for (auto& word : input_words) {
    int overrange = 0;
    plant.word(word.data(), &overrange);
  }
  BlockAccumulator accumulator;
  std::vector<uint16_t> out(slots);
  std::vector<int32_t> d(slots);
  std::vector<int32_t> e(slots);
  for (int m = 0; m < words; ++m) {
    const uint16_t* prev = m > 0 ? input_words[m - 1].data() : nullptr;
    correct_word(bench.config, prev, input_words[m].data(), input_words[m + 1].data(), m > 0, true,
                 bench.live, false, out.data(), d.data(), e.data());
    if (m == 0) {
      accumulator.prime(bench.config, block_log2, out.data(), d.data(), e.data());
      continue;
    }
    int clip = 0;
    for (int s = 0; s < slots; ++s) {
      if (input_words[m][s] <= 0x0010 || input_words[m][s] >= 0xFFEF) clip |= 1 << s;
    }
    accumulator.add(out.data(), d.data(), e.data(), clip);
  }
  bench.stats = accumulator.stats();
}

void model_set_live(int kind, int slot, int value) {
  bench.live.kind(kind)[slot] = static_cast<int16_t>(value);
}

int model_get_live(int kind, int slot) { return bench.live.kind(kind)[slot]; }

void model_set_settings(int lim_clip, int lim_activity, int lim_locked, int lim_narrow,
                        int lim_converged, int conv_blocks, int mu_acq, int mu_track,
                        int acq_blocks, int clamp_gain, int clamp_delay, int clamp_bw) {
  UpdateSettings& u = bench.settings;
  u.lim_clip = static_cast<uint32_t>(lim_clip);
  u.lim_activity = static_cast<uint32_t>(lim_activity);
  u.lim_locked = static_cast<uint32_t>(lim_locked);
  u.lim_narrow = static_cast<uint32_t>(lim_narrow);
  u.lim_converged = static_cast<uint32_t>(lim_converged);
  u.conv_blocks = static_cast<uint32_t>(conv_blocks);
  u.mu_acq = static_cast<uint32_t>(mu_acq);
  u.mu_track = static_cast<uint32_t>(mu_track);
  u.acq_blocks = static_cast<uint32_t>(acq_blocks);
  u.clamp_gain = static_cast<uint32_t>(clamp_gain);
  u.clamp_delay = static_cast<uint32_t>(clamp_delay);
  u.clamp_bw = static_cast<uint32_t>(clamp_bw);
}

// Runs update() on the current block against a copy of the state. The copy is kept by
// model_take() when the bench sees the load taken, and dropped otherwise.
int model_run(int block_log2) {
  bench.proposed = bench.state;
  bench.result = ost_skew::update(bench.config, bench.stats, block_log2, bench.live,
                                  bench.settings, bench.proposed);
  return static_cast<int>(bench.result.code);
}

void model_take() {
  bench.state = bench.proposed;
  bench.live = bench.result.next;
}

int model_next(int kind, int slot) { return bench.result.next.kind(kind)[slot]; }

int model_clamped_now() { return bench.result.clamped_now; }

int model_converged_rise() { return bench.result.converged_rise; }

// 0 used blocks, 1 converged run, 2 converged, 3 clamped
int model_state(int which) {
  const UpdateState& s = bench.state;
  switch (which) {
    case 0:
      return static_cast<int>(s.used_blocks);
    case 1:
      return static_cast<int>(s.converged_run);
    case 2:
      return s.converged;
    default:
      return s.clamped;
  }
}

void model_restart() {
  const bool clamped = bench.state.clamped;
  bench.state = UpdateState{};
  bench.state.clamped = clamped;
}

void model_reset() {
  bench.state = UpdateState{};
  bench.live = ParamSet(bench.config.slots);
}

}  // extern "C"
