// reference side of the update bench: block statistics, the live set and update() of the model
#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <random>
#include <vector>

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

// block statistics of the plant through the correction with the live set
void measure(ost_skew::Plant& plant, int block_log2) {
  using namespace ost_skew;
  const int slots = bench.config.slots;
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

// A smooth block: powers near 4,000 a word, lag products in fixed ratios (2^-16) to the two slots'
// own powers, slot sums near zero, and sensitivities in fixed proportion to the mean power.
struct SmoothBlock {
  std::vector<int64_t> power;
  std::vector<int64_t> ratio1;
  std::vector<int64_t> ratio2;
  std::vector<int64_t> sum;
  std::vector<int64_t> parity;
};

SmoothBlock draw_smooth_block(int block_log2, int64_t ratio1, int64_t spread1, int64_t ratio2,
                              int64_t spread2) {
  const int slots = bench.config.slots;
  const int64_t words = int64_t{1} << block_log2;
  SmoothBlock block;
  for (auto* values : {&block.power, &block.ratio1, &block.ratio2, &block.sum, &block.parity}) {
    values->resize(slots);
  }
  for (int s = 0; s < slots; ++s) {
    block.power[s] = (4000 + draw(-8, 8)) * words;
    block.ratio1[s] = ratio1 + draw(-spread1, spread1);
    block.ratio2[s] = ratio2 + draw(-spread2, spread2);
    block.sum[s] = draw(-8, 8) * (int64_t{1} << (block_log2 / 2));
    block.parity[s] = draw(-8, 8) * (int64_t{1} << (block_log2 / 2));
  }
  return block;
}

// the block's statistics with lag 0 of each slot as given and lag1_offset added to its lag 1
void set_smooth_stats(const SmoothBlock& block, const std::vector<int64_t>& lag0,
                      const std::vector<int64_t>& lag1_offset, int block_log2) {
  using ost_skew::kSensKinds;
  // a, c1, c1', c2, c2', k1 and k2 in 2^-16, and the divisor of each sensitivity
  const int64_t relative[kSensKinds] = {1300, 650, -650, 7900, 2000, 6550, 650, 0};
  const int64_t scale[kSensKinds] = {8, 8, 8, 8, 8, 2, 2, 0};
  const int slots = bench.config.slots;
  BlockStats& s = bench.stats;
  s = BlockStats{};
  int64_t total = 0;
  for (int slot = 0; slot < slots; ++slot) {
    const int64_t own1 = (lag0[slot] + lag0[(slot + slots - 1) % slots]) / 2;
    const int64_t own2 = (lag0[slot] + lag0[(slot + slots - 2) % slots]) / 2;
    s.lag[0][slot] = lag0[slot];
    s.lag[1][slot] = own1 / 65536 * block.ratio1[slot] + lag1_offset[slot];
    s.lag[2][slot] = own2 / 65536 * block.ratio2[slot];
    s.sum[slot] = block.sum[slot];
    s.parity[slot] = block.parity[slot];
    total += lag0[slot];
  }
  const int64_t mean = total / slots;
  for (int k = 0; k < kSensKinds; ++k) s.sens[k] = mean / 65536 * relative[k] * scale[k];
  s.clip = 0;
  s.words = static_cast<uint32_t>(int64_t{1} << block_log2);
}

// The edge of holds along the offsets step, 2 step, 4 step and so on from 0, where holds is taken
// to be true, then bisected: inside the last offset where it is true, outside the first where it
// is false. False when every offset up to reach holds.
template <typename Holds>
bool find_edge(Holds holds, int64_t step, int64_t reach, int64_t& inside, int64_t& outside) {
  inside = 0;
  outside = step;
  while (holds(outside)) {
    inside = outside;
    outside *= 2;
    if (std::llabs(outside) > reach) return false;
  }
  while (std::llabs(outside - inside) > 1) {
    const int64_t middle = inside + (outside - inside) / 2;
    if (holds(middle)) {
      inside = middle;
    } else {
      outside = middle;
    }
  }
  return true;
}

}  // namespace

extern "C" {

int model_run(int block_log2);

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
// per-slot spread, lag products below the two slots' own powers, slot sums near zero. spread is in
// units of 2^-16 of the power (an eighth of it for the lag products) and lock in whole LSB of slot
// mean.
void model_random_stats(int block_log2, int power, int spread, int lock, int clip) {
  BlockStats& s = bench.stats;
  const int slots = bench.config.slots;
  const int64_t words = int64_t{1} << block_log2;
  s = BlockStats{};
  std::vector<int64_t> slot_power(slots);
  for (int slot = 0; slot < slots; ++slot) {
    slot_power[slot] = power + draw(-spread, spread) * power / 65536;
    const int64_t mean = draw(-lock, lock);
    s.sum[slot] = mean * words + draw(-8, 8) * (int64_t{1} << (block_log2 / 2));
    s.parity[slot] = draw(-lock, lock) * words + draw(-8, 8) * (int64_t{1} << (block_log2 / 2));
    s.lag[0][slot] = slot_power[slot] * words + mean * mean * words;
  }
  for (int slot = 0; slot < slots; ++slot) {
    const int64_t own1 = (slot_power[slot] + slot_power[(slot + slots - 1) % slots]) / 2;
    const int64_t own2 = (slot_power[slot] + slot_power[(slot + slots - 2) % slots]) / 2;
    s.lag[1][slot] = (own1 * (45000 + draw(-spread, spread) / 8) / 65536) * words;
    s.lag[2][slot] = (own2 * (20000 + draw(-spread, spread) / 8) / 65536) * words;
  }
  for (int k = 0; k < ost_skew::kSensKinds; ++k) {
    s.sens[k] = draw(-power, power) * (words / 8) * 2;
  }
  s.clip = static_cast<uint32_t>(std::min<int64_t>(clip, 16 * words));
  s.words = static_cast<uint32_t>(words);
}

// Statistics of a block measured on the plant through the correction with the live set. Inputs:
// 0 the acceptance multitone, 1 a sine at 0.05 fs, 2 a tone locked at fs/8 under the multitone,
// 3 a small sine, 4 an overdriven sine, 5 two equal tones at 0.1 and 0.4 fs, 6 a sine near 0.45 fs,
// above the band of the filters, 7 a sine near 0.415 fs, just inside it.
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
    case 6:
      tones.push_back({0.45 + 0.001 * random.uniform(), dbfs_amplitude(-1.0), 0.7});
      break;
    case 7:
      tones.push_back({0.415 + 0.001 * random.uniform(), dbfs_amplitude(-1.0), 0.7});
      break;
    default:
      tones = make_multitone(0.02, 0.4, rms, 32, random);
      break;
  }
  plant.set_tones(tones);
  plant.restart(static_cast<uint64_t>(random.next() & 0xFFFF));
  measure(plant, block_log2);
}

// Statistics of two equal tones at 0.1 and 0.4 fs on a matched plant, the sum of their phases
// phase_step x pi/4. The sum decides whether the alternating slot pattern lands in lag 0 or lag 1.
void model_two_tone_stats(int seed, int block_log2, int phase_step) {
  using namespace ost_skew;
  Random random(static_cast<uint64_t>(seed) * 104729 + 11);
  Plant plant(bench.config.slots);
  plant.seed(static_cast<uint64_t>(seed));
  for (int s = 0; s < bench.config.slots; ++s) {
    Lane lane;
    lane.bandwidth_ghz = kNominalBandwidthGhz;
    plant.set_lane(s, lane);
  }
  plant.set_noise(0.5);
  const double first = 2.0 * M_PI * random.uniform();
  const double sum = phase_step * M_PI / 4.0;
  plant.set_tones({{0.1, dbfs_amplitude(-7.0), first}, {0.4, dbfs_amplitude(-7.0), sum - first}});
  plant.restart(static_cast<uint64_t>(random.next() & 0xFFFF));
  measure(plant, block_log2);
}

// Statistics that put one bound of the residual test (0 gain, 1 delay, 2 lag-0 error) just below
// its limit, or with above set just past it. A smooth block is built from fixed relative
// sensitivities, then one statistic of one slot is moved by bisection to the last value that the
// update still uses: lag 0 for the gain and the lag-0 error (the lag products following the two
// slots' own powers) and lag 1 for the delay. The lag-0 error is met first only on a NARROWBAND
// block, whose gain residual is 0. Returns the bound that was met, or -1 if none was.
int model_limit_stats(int kind, int above, int block_log2) {
  using namespace ost_skew;
  const int slots = bench.config.slots;
  const int64_t words = int64_t{1} << block_log2;
  const int target = static_cast<int>(draw(0, slots - 1));
  const int64_t sign = draw(0, 1) ? 1 : -1;
  const SmoothBlock block = draw_smooth_block(block_log2, 45000, 2, 20000, 2);

  auto build = [&](int64_t shift) {
    std::vector<int64_t> lag0 = block.power;
    std::vector<int64_t> lag1_offset(slots, 0);
    if (kind == 1) {
      lag1_offset[target] = shift;
    } else {
      lag0[target] += shift;
    }
    set_smooth_stats(block, lag0, lag1_offset, block_log2);
  };
  auto used = [&](int64_t shift) {
    build(shift);
    const Code code = static_cast<Code>(model_run(block_log2));
    return code == Code::Updated || code == Code::Narrowband;
  };

  // a shift far enough to lock, then the boundary between the two
  int64_t below = 0;
  int64_t beyond = 0;
  if (!find_edge(used, sign, words * 4000, below, beyond)) return -1;

  // the bound nearest its limit on the side still used
  used(below);
  const UpdateTrace& trace = bench.result.trace;
  const int64_t limit[3] = {int64_t{1} << 19, int64_t{1} << 21, int64_t{1} << 21};
  const std::array<int64_t, kMaxSlots>* bounded[3] = {&trace.residual[0], &trace.residual[1],
                                                      &trace.error[0]};
  int nearest = -1;
  double nearest_ratio = 0.0;
  for (int k = 0; k < 3; ++k) {
    const auto& values = *bounded[k];
    int64_t peak = 0;
    for (int s = 0; s < slots; ++s) peak = std::max<int64_t>(peak, std::llabs(values[s]));
    const double ratio = static_cast<double>(peak) / static_cast<double>(limit[k]);
    if (ratio > nearest_ratio) {
      nearest = k;
      nearest_ratio = ratio;
    }
  }
  if (above) build(beyond);
  return nearest_ratio > 0.999 ? nearest : -1;
}

// Statistics of the acceptance multitone with a tone locked at fs/SLOTS on a matched plant, its
// amplitude bisected to where the spread test of LOCKED changes. With above set the block is just
// past the limit, otherwise just below it. Returns 1 when the limit was met.
int model_locked_tone_stats(int seed, int above, int block_log2) {
  using namespace ost_skew;
  const int slots = bench.config.slots;
  auto build = [&](double amplitude) {
    Random random(static_cast<uint64_t>(seed) * 7919 + 5);
    Plant plant(slots);
    plant.seed(static_cast<uint64_t>(seed));
    for (int s = 0; s < slots; ++s) {
      Lane lane;
      lane.bandwidth_ghz = kNominalBandwidthGhz;
      plant.set_lane(s, lane);
    }
    plant.set_noise(0.5);
    std::vector<Tone> tones =
        make_multitone(0.02, 0.4, dbfs_amplitude(-12.0) / std::sqrt(2.0), 32, random);
    tones.push_back({1.0 / slots, amplitude, 0.4});
    plant.set_tones(tones);
    plant.restart(static_cast<uint64_t>(random.next() & 0xFFFF));
    measure(plant, block_log2);
  };
  auto spread_locked = [&](double amplitude) {
    build(amplitude);
    model_run(block_log2);
    const UpdateTrace& trace = bench.result.trace;
    int slot_bits = 0;
    while ((1 << slot_bits) < slots) ++slot_bits;
    const int shift = block_log2 + slot_bits - 12;
    return (static_cast<__int128>(trace.spread_sum) << shift) > trace.lock_bound ||
           (static_cast<__int128>(trace.spread_parity) << shift) > trace.lock_bound;
  };

  double below = 0.0;
  double beyond = 1.0;
  if (spread_locked(below)) return 0;
  while (!spread_locked(beyond)) {
    below = beyond;
    beyond *= 2.0;
    if (beyond > 4096.0) return 0;
  }
  for (int step = 0; step < 40; ++step) {
    const double middle = 0.5 * (below + beyond);
    if (spread_locked(middle)) {
      beyond = middle;
    } else {
      below = middle;
    }
  }
  build(above ? beyond : below);
  return beyond - below < 1e-6 * beyond ? 1 : 0;
}

// Statistics of a smooth block whose lag-1 mean m_1 lies at the bound of the delay hold, -7 x 2^21.
// Every slot's lag-1 product moves by one common offset, found by bisection, so that m_1 of the
// block is exactly at the bound, or with above set one below it. Blocks of 2^13 words or more keep
// each lag-1 error's step per offset below one, so m_1 takes every value across the bound. Returns
// 1 when the block reached is the one asked for.
int model_high_band_stats(int above, int block_log2) {
  const int slots = bench.config.slots;
  const int64_t words = int64_t{1} << block_log2;
  const int64_t bound = -(int64_t{7} << 21);
  const SmoothBlock block = draw_smooth_block(block_log2, -57300, 24, 41700, 2);

  auto lag1_mean = [&](int64_t offset) {
    set_smooth_stats(block, block.power, std::vector<int64_t>(slots, offset), block_log2);
    model_run(block_log2);
    return bench.result.trace.error_mean[1];
  };
  auto at_or_above = [&](int64_t offset) { return lag1_mean(offset) >= bound; };

  // the last offset at or above the bound and the first below it
  int64_t at = 0;
  int64_t below = 0;
  if (!at_or_above(0) || !find_edge(at_or_above, -1, words * 4000, at, below)) return 0;

  const int64_t reached = lag1_mean(above ? below : at);
  return reached == (above ? bound - 1 : bound) ? 1 : 0;
}

void model_set_live(int kind, int slot, int value) {
  bench.live.kind(kind)[slot] = static_cast<int16_t>(value);
}

int model_get_live(int kind, int slot) { return bench.live.kind(kind)[slot]; }

void model_set_settings(int lim_clip, int lim_activity, int lim_locked, int lim_narrow,
                        int lim_regular, int lim_converged, int conv_blocks, int mu_acq,
                        int mu_track, int mu_bw, int acq_blocks, int clamp_gain, int clamp_delay,
                        int clamp_bw) {
  UpdateSettings& u = bench.settings;
  u.lim_clip = static_cast<uint32_t>(lim_clip);
  u.lim_activity = static_cast<uint32_t>(lim_activity);
  u.lim_locked = static_cast<uint32_t>(lim_locked);
  u.lim_narrow = static_cast<uint32_t>(lim_narrow);
  u.lim_regular = static_cast<uint32_t>(lim_regular);
  u.lim_converged = static_cast<uint32_t>(lim_converged);
  u.conv_blocks = static_cast<uint32_t>(conv_blocks);
  u.mu_acq = static_cast<uint32_t>(mu_acq);
  u.mu_track = static_cast<uint32_t>(mu_track);
  u.mu_bw = static_cast<uint32_t>(mu_bw);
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

// largest abs(e_0(s)) of the last run, 0 when it stopped before the slot errors
long long model_lag0_peak() {
  int64_t peak = 0;
  for (int s = 0; s < bench.config.slots; ++s) {
    peak = std::max<int64_t>(peak, std::llabs(bench.result.trace.error[0][s]));
  }
  return peak;
}

int model_narrow() { return bench.result.trace.narrow; }

int model_delay_hold() { return bench.result.trace.delay_hold; }

// m_1 and k_1 of the last run, 0 when it stopped before them
long long model_lag1_mean() { return bench.result.trace.error_mean[1]; }

long long model_delay_sensitivity() { return bench.result.trace.k1; }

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
