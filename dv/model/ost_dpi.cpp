#include <algorithm>
#include <array>
#include <cstdint>

#include "ost_model.h"
#include "ost_plant.h"

namespace {

ost::Plant plant;
ost::Model model;
ost::Random setup_random(1);
ost::Random traffic_random(2);
std::array<uint16_t, ost::kModelLanes> sampled_code{};
uint16_t sampled_overrange = 0;

double milli(int value) { return value / 1000.0; }

}  // namespace

extern "C" {

// sizes of the build under test
void model_configure(int lanes, int code_width) {
  plant.configure(lanes, code_width);
  model.configure(lanes, code_width);
}

// plant
void plant_reset(int seed) {
  plant.reset(static_cast<uint64_t>(seed) * 0x100000001B3ull + 7);
  setup_random.seed(static_cast<uint64_t>(seed) ^ 0x5DEECE66Dull);
  traffic_random.seed(static_cast<uint64_t>(seed) ^ 0x2545F4914F6CDD1Dull);
}

void plant_ideal(int lane) { plant.set_ideal(lane); }

void plant_random_inl(int lane, int peak_milli, int steps) {
  plant.set_random_inl(lane, milli(peak_milli), steps != 0);
}

void plant_offset(int lane, int offset_milli) { plant.set_offset(lane, milli(offset_milli)); }

void plant_noise(int rms_milli) { plant.set_noise(milli(rms_milli)); }

void plant_uniform(int low_milli, int high_milli) {
  ost::Signal signal;
  signal.kind = ost::kSignalUniform;
  signal.low = milli(low_milli);
  signal.high = milli(high_milli);
  plant.set_signal(signal);
}

void plant_multitone(int center_milli, int amplitude_milli, int tones) {
  ost::Signal signal;
  signal.kind = ost::kSignalMultiTone;
  signal.center = milli(center_milli);
  signal.amplitude = milli(amplitude_milli);
  signal.tones = tones < 1 ? 1 : (tones > 8 ? 8 : tones);
  for (int i = 0; i < signal.tones; ++i) {
    // away from every multiple of fs/16
    signal.tone_frequency[i] = 0.0137 + 0.0291 * i + 0.003 * setup_random.uniform();
    signal.tone_phase[i] = 6.283185307179586 * setup_random.uniform();
  }
  plant.set_signal(signal);
}

void plant_sine(int center_milli, int amplitude_milli, int frequency_ppm) {
  ost::Signal signal;
  signal.kind = ost::kSignalSine;
  signal.center = milli(center_milli);
  signal.amplitude = milli(amplitude_milli);
  signal.frequency = frequency_ppm * 1e-6;
  signal.phase = 6.283185307179586 * setup_random.uniform();
  plant.set_signal(signal);
}

// sine of exactly `bin` cycles in `length` samples, for coherent captures
void plant_sine_bin(int center_milli, int amplitude_milli, int bin, int length) {
  ost::Signal signal;
  signal.kind = ost::kSignalSine;
  signal.center = milli(center_milli);
  signal.amplitude = milli(amplitude_milli);
  signal.frequency = static_cast<double>(bin) / length;
  signal.phase = 6.283185307179586 * setup_random.uniform();
  plant.set_signal(signal);
}

// a comb signal, built up by plant_comb_add
void plant_comb(int center_milli) {
  ost::Signal signal;
  signal.kind = ost::kSignalComb;
  signal.center = milli(center_milli);
  plant.set_signal(signal);
}

void plant_comb_add(int fundamental_ppb, int tones, int peak_milli) {
  plant.signal().combs.push_back(ost::make_comb(fundamental_ppb * 1e-9, tones, milli(peak_milli)));
}

void plant_constant(int code) {
  ost::Signal signal;
  signal.kind = ost::kSignalConstant;
  signal.constant = code;
  plant.set_signal(signal);
}

void plant_raw_codes(int overrange_ppm) {
  ost::Signal signal;
  signal.kind = ost::kSignalRawCodes;
  signal.overrange_probability = overrange_ppm * 1e-6;
  plant.set_signal(signal);
}

void plant_step() { plant.step(); }
int plant_code(int lane) { return plant.code(lane); }
int plant_overrange(int lane) { return plant.overrange(lane); }

// seeded draws for the testbench
int setup_draw(int limit) { return static_cast<int>(setup_random.below(static_cast<uint32_t>(limit))); }
int traffic_draw(int limit) {
  return static_cast<int>(traffic_random.below(static_cast<uint32_t>(limit)));
}

// correction path
void model_reset() { model.reset(); }
void model_set_overrange_mode(int mode) { model.set_overrange_mode(mode); }

int model_order_apply(int pending0, int pending1, long long effective_cycle) {
  std::array<uint8_t, ost::kModelLanes> order{};
  for (int slot = 0; slot < 8; ++slot) {
    order[slot] = static_cast<uint8_t>((static_cast<uint32_t>(pending0) >> (4 * slot)) & 0xF);
    order[slot + 8] = static_cast<uint8_t>((static_cast<uint32_t>(pending1) >> (4 * slot)) & 0xF);
  }
  return model.order_apply(order, effective_cycle) ? 1 : 0;
}

void model_sample_lane(int lane, int code, int overrange) {
  sampled_code[lane] = static_cast<uint16_t>(code);
  if (overrange)
    sampled_overrange |= static_cast<uint16_t>(1u << lane);
  else
    sampled_overrange &= static_cast<uint16_t>(~(1u << lane));
}

void model_take(long long cycle, int boundary) {
  model.take(cycle, sampled_code, sampled_overrange, boundary != 0);
}

void model_idle(long long cycle, int boundary) { model.idle_cycle(cycle, boundary != 0); }

int model_output(long long cycle, int marker) { return model.output(cycle, marker != 0); }
int model_out_slot(int slot) { return model.expected_slot(slot); }
int model_out_overrange(int slot) { return model.expected_slot_overrange(slot); }
int model_out_generation() { return model.expected_generation(); }
long long model_out_latency() { return model.output_latency(); }
long long model_out_index() { return static_cast<long long>(model.output_index()); }
int model_pending() { return static_cast<int>(model.pending()); }
long long model_oldest_cycle() { return model.oldest_cycle(); }
long long model_word_count() { return static_cast<long long>(model.word_count()); }
long long model_word_cycle(long long index) {
  if (index < 0 || static_cast<uint64_t>(index) >= model.word_count()) return -1;
  return model.history()[static_cast<size_t>(index)].cycle;
}

// tables, map and commit
int model_table_word(int table, int word) {
  return static_cast<int>(model.table_word(table, word));
}
int model_entry(int table, int code) { return model.entry(table, code); }
int model_map(int lane) { return model.map(lane); }
int model_spare() { return model.spare(); }
int model_spare_state() { return model.spare_state(); }
int model_spare_lane() { return model.spare_lane(); }
int model_generation() { return model.generation(); }
int model_lane_generation(int lane) { return model.lane_generation(lane); }
long long model_commit_index() { return static_cast<long long>(model.commit_index()); }
int model_commits() { return model.commits(); }
int model_armed() { return model.armed() ? 1 : 0; }
int model_timeout_alone() { return model.timeout_alone() ? 1 : 0; }

int model_command_claim() { return model.command_claim(); }
int model_command_release() { return model.command_release(); }
int model_command_discard() { return model.command_discard(); }
int model_command_commit(int lane, int policy, long long arm_cycle, int timeout) {
  return model.command_commit(lane, policy, arm_cycle, static_cast<uint32_t>(timeout));
}
int model_command_revert(int policy, long long arm_cycle, int timeout) {
  return model.command_revert(policy, arm_cycle, static_cast<uint32_t>(timeout));
}
int model_command_cancel() { return model.command_cancel(); }
void model_schedule_command(int kind, int lane, int policy, int timeout, long long command_cycle) {
  model.schedule_command(kind, lane, policy, static_cast<uint32_t>(timeout), command_cycle);
}
int model_command_result() { return model.command_result(); }
int model_armed_selected() { return model.armed_selected() ? 1 : 0; }
void plant_missing_code(int lane, int code) { plant.set_missing_code(lane, code); }
int model_host_write(int table, int word, int data) {
  return model.host_write(table, word, static_cast<uint32_t>(data)) ? 1 : 0;
}

// calibration
void model_set_limit(int offset, int value) {
  ost::Limits& limits = model.limits();
  const uint32_t v = static_cast<uint32_t>(value);
  switch (offset) {
    case 0x040: limits.clip = v & 0xFFFF; break;
    case 0x044: limits.min_span = v & 0x1FFF; break;
    case 0x048: limits.dist = v & 0xFFFF; break;
    case 0x04C: limits.min_bin = v; break;
    case 0x050: limits.inl = v & 0xFFFF; break;
    case 0x054: limits.clamp = v & 0xFFFF; break;
    case 0x058: limits.tail = v & 0xFFFF; break;
    default: break;
  }
}

int model_calibrate(long long record_index, int record_log2, int target, int seed, int claim_ok) {
  return model.calibrate(static_cast<uint64_t>(record_index), record_log2, target,
                         static_cast<uint16_t>(seed), claim_ok != 0);
}

void model_arm_build(int target, int policy) { model.arm_build(target, policy); }
void model_set_hist(int select, int bin, int count) {
  model.set_hist(select, bin, static_cast<uint32_t>(count));
}
void model_set_counts(long long accepted, long long overrange) {
  model.set_counts(static_cast<uint64_t>(accepted), static_cast<uint64_t>(overrange));
}
int model_solve_loaded(int target) { return model.solve_loaded(target); }
void model_calibration_reset() { model.calibration_reset(); }
void model_build_claim() { model.build_claim(); }
int model_hist_bin(int select, int bin) { return static_cast<int>(model.hist_bin(select, bin)); }

// occurrences of one code in a histogram over the first words of a relative record, for reads made
// while it accumulates
int model_hist_count(int select, int bin, long long record_index, long long words, int target,
                     int seed) {
  const auto& history = model.history();
  uint16_t state = static_cast<uint16_t>(seed);
  int count = 0;
  for (long long n = 0; n < words; ++n) {
    const uint64_t index = static_cast<uint64_t>(record_index + n);
    if (index >= history.size()) break;
    const int lane = select ? (state & (model.lanes() - 1)) : target;
    if (history[index].code[lane] == bin) ++count;
    state = ost::lfsr_next(state);
  }
  return count;
}

// valid words taken before a cycle
long long model_words_before(long long cycle) {
  const auto& history = model.history();
  const auto first = std::lower_bound(
      history.begin(), history.end(), cycle,
      [](const ost::Word& word, long long value) { return word.cycle < value; });
  return static_cast<long long>(first - history.begin());
}
long long model_accepted() { return static_cast<long long>(model.stats().accepted); }
long long model_eligible() { return static_cast<long long>(model.stats().eligible); }
long long model_overrange_count() { return static_cast<long long>(model.stats().overrange); }
int model_span_low() { return model.stats().k_lo; }
int model_span_high() { return model.stats().k_hi; }
int model_built_entry(int code) { return model.built_entry(code); }

// largest |b(k) - 16k| over the span, for reports
int model_inl_peak() {
  int peak = 0;
  for (int code = model.stats().k_lo; code <= model.stats().k_hi; ++code) {
    const int error = model.built_entry(code) - 16 * code;
    peak = std::max(peak, error < 0 ? -error : error);
  }
  return peak;
}

}  // extern "C"
