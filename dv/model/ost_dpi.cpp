#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstdint>
#include <vector>

#include "ost_model.h"
#include "ost_plant.h"

namespace {

ost::Plant plant;
ost::Model model;
ost::Random setup_random(1);
ost::Random traffic_random(2);
std::vector<ost::Register> registers = ost::register_map(ost::kModelLanes, 12, 32);
int register_lanes = ost::kModelLanes;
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

// histogram bins of a build with bins narrower than 32 bits
void model_bin_width(int bin_width) { model.set_bin_width(bin_width); }

// register map at the build's sizes
void model_register_map(int lanes, int code_width, int bin_width) {
  registers = ost::register_map(lanes, code_width, bin_width);
  register_lanes = lanes;
}
int model_register_count() { return static_cast<int>(registers.size()); }
int model_register_offset(int index) { return static_cast<int>(registers[index].offset); }
int model_register_access(int index) { return registers[index].access; }
int model_register_reset(int index) { return static_cast<int>(registers[index].reset); }
int model_register_fields(int index) { return static_cast<int>(registers[index].fields); }
int model_register_stored(int index) { return static_cast<int>(registers[index].stored); }
int model_register_refused(int offset, int value) {
  return ost::register_refused(static_cast<uint32_t>(offset), static_cast<uint32_t>(value),
                               register_lanes)
             ? 1
             : 0;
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
void model_schedule_overrange_mode(int mode, long long access_cycle) {
  model.schedule_overrange_mode(mode, access_cycle);
}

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
  if (index < 0 || static_cast<uint64_t>(index) >= model.word_count() ||
      static_cast<uint64_t>(index) < model.first_kept_word())
    return -1;
  return model.word_at(static_cast<uint64_t>(index)).cycle;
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
    case 0x05C: limits.end = v & 0xFFFF; break;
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
  uint16_t state = static_cast<uint16_t>(seed);
  int count = 0;
  for (long long n = 0; n < words; ++n) {
    const uint64_t index = static_cast<uint64_t>(record_index + n);
    if (index < model.first_kept_word() || index >= model.word_count()) break;
    const int lane = select ? (state & (model.lanes() - 1)) : target;
    if (model.word_at(index).code[lane] == bin) ++count;
    state = ost::lfsr_next(state);
  }
  return count;
}

// valid words taken before a cycle
long long model_words_before(long long cycle) {
  uint64_t low = model.first_kept_word();
  uint64_t high = model.word_count();
  while (low < high) {
    const uint64_t middle = low + (high - low) / 2;
    if (model.word_at(middle).cycle < cycle)
      low = middle + 1;
    else
      high = middle;
  }
  return static_cast<long long>(low);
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

// absolute mode
extern "C" {

void plant_calibration_sine(int center_milli, int amplitude_milli, int golden_multiple) {
  plant.set_calibration_sine(milli(center_milli), milli(amplitude_milli), golden_multiple,
                             6.283185307179586 * setup_random.uniform());
}
// a tone of whole cycles per word plus a drift given in cycles per 2^30 words
void plant_calibration_tone(int center_milli, int amplitude_milli, int whole, int drift) {
  plant.set_calibration_tone(milli(center_milli), milli(amplitude_milli),
                             whole + std::ldexp(static_cast<double>(drift), -30),
                             6.283185307179586 * setup_random.uniform());
}
void plant_select_calibration(int on) { plant.select_calibration(on != 0); }
int plant_calibration_selected() { return plant.calibration_selected() ? 1 : 0; }
void plant_gain(int lane, int gain_ppm) { plant.set_gain(lane, 1.0 + gain_ppm * 1e-6); }
double plant_input_level(int lane, int k) { return plant.input_level(lane, k); }

void model_ack_port(long long cycle, int level) { model.ack_port(cycle, level != 0); }
int model_ack_level(long long cycle) { return model.ack_level(cycle) ? 1 : 0; }
int model_ack_guard(long long cycle) { return model.ack_guard(cycle) ? 1 : 0; }

int model_calibrate_absolute(long long record_index, int record_log2, int target, int seed,
                             int claim_ok, int curve_pass) {
  return model.calibrate_absolute(static_cast<uint64_t>(record_index), record_log2, target,
                                  static_cast<uint16_t>(seed), claim_ok != 0, curve_pass != 0);
}
int model_accumulate_absolute(long long record_index, int record_log2, int target, int seed,
                              long long stop_cycle) {
  return model.accumulate_absolute(static_cast<uint64_t>(record_index), record_log2, target,
                                   static_cast<uint16_t>(seed), stop_cycle)
             ? 1
             : 0;
}
long long model_progress_failure(long long request_cycle, int timeout, long long record_index,
                                 int record_log2) {
  return model.progress_failure(request_cycle, static_cast<uint32_t>(timeout),
                                static_cast<uint64_t>(record_index), record_log2);
}
int model_statistics_absolute() { return model.statistics_absolute(); }
int model_solve_loaded_absolute() { return model.solve_loaded_absolute(); }
long long model_record_words() { return static_cast<long long>(model.record_words()); }
long long model_last_eligible_cycle() { return model.last_eligible_cycle(); }
long long model_eligible_cycle(int n) {
  const auto& cycles = model.eligible_cycles();
  return n >= 0 && static_cast<size_t>(n) < cycles.size() ? cycles[n] : -1;
}
int model_target_level(int k) { return model.target_level(k); }
int model_reference_level(int k) { return model.reference_level(k); }
int model_curve(int j) { return model.curve(j); }
int model_curve_valid() { return model.curve_valid() ? 1 : 0; }
int model_curve_clear(int running) { return model.command_curve_clear(running != 0); }
void model_curve_pass() { model.curve_pass(); }
void model_abort_build(int written) { model.abort_build(written != 0); }
void model_forget_before(long long index) { model.forget_before(static_cast<uint64_t>(index)); }
int model_new_entry(int code) { return model.new_entry(code); }
// a script run from the testbench, its output in the simulation log
int run_command(const char* command) {
  std::fflush(stdout);
  const int status = std::system(command);
  return status == 0 ? 0 : (status < 0 ? -1 : (status >> 8) | 1);
}
long long model_endpoint_span() { return model.stats().d; }
int model_gain() { return static_cast<int>(model.stats().gain); }

}  // extern "C"

// Design review case on exact histograms: sub-ADC 0 sits 2 LSB above the others. Its absolute table
// must agree with sub-ADC 1's at equal inputs, and a relative calibration through the written curve
// must leave it where the absolute one put it.
namespace {

constexpr uint64_t kExactTotal = uint64_t{1} << 30;

// counts of one sub-ADC, rounded on the cumulative, from the probability below each input level
template <typename Below>
void exact_counts(const ost::Plant& source, int lane, Below below, std::array<double, 4096>& share) {
  double previous = 0.0;
  for (int k = 0; k < 4096; ++k) {
    const double through = k < 4095 ? below(source.input_level(lane, k + 1)) : 1.0;
    share[k] = through - previous;
    previous = through;
  }
}

void load_counts(ost::Model& target, int select, const std::array<double, 4096>& share) {
  double sum = 0.0;
  uint64_t previous = 0;
  for (int k = 0; k < 4096; ++k) {
    sum += share[k];
    const uint64_t through = k < 4095 ? static_cast<uint64_t>(std::llround(sum * kExactTotal)) : kExactTotal;
    target.set_hist(select, k, static_cast<uint32_t>(through - previous));
    previous = through;
  }
}

struct ReviewCase {
  bool done = false;
  int equal_input_milli = 0;
  int relative_milli = 0;
  int identity_milli = 0;
  int relative_peak_milli = 0;
  int result = -1;
};

ReviewCase review;

void run_review() {
  ost::Plant source;
  source.reset(99);
  ost::Random draw(7);
  for (int lane = 0; lane < ost::kLanes; ++lane) source.set_random_inl(lane, 3.0, true);
  source.set_offset(0, 2.0);
  const double amplitude = 2068.0;
  auto sine_below = [&](double level) {
    return 0.5 + std::asin(std::clamp((level - 2047.5) / amplitude, -1.0, 1.0)) / M_PI;
  };
  auto uniform_below = [&](double level) { return std::clamp((level - 300.0) / 3500.0, 0.0, 1.0); };

  std::array<std::array<double, 4096>, ost::kLanes> sine{};
  std::array<std::array<double, 4096>, ost::kLanes> user{};
  std::array<double, 4096> sine_mix{};
  std::array<double, 4096> user_mix{};
  for (int lane = 0; lane < ost::kLanes; ++lane) {
    exact_counts(source, lane, sine_below, sine[lane]);
    exact_counts(source, lane, uniform_below, user[lane]);
    for (int k = 0; k < 4096; ++k) {
      sine_mix[k] += sine[lane][k] / ost::kLanes;
      user_mix[k] += user[lane][k] / ost::kLanes;
    }
  }

  // absolute tables of sub-ADCs 0 and 1, and the curve
  std::array<std::array<int32_t, 4096>, 2> absolute{};
  std::vector<int32_t> curve(4096);
  for (int lane = 0; lane < 2; ++lane) {
    ost::Model calibration;
    calibration.limits().clip = 0xFFFF;
    calibration.limits().inl = 0xFFFF;
    load_counts(calibration, 0, sine[lane]);
    load_counts(calibration, 1, sine_mix);
    calibration.set_counts(kExactTotal, 0);
    review.result = calibration.solve_loaded_absolute();
    if (review.result != ost::kResultOk) return;
    for (int k = 0; k < 4096; ++k) absolute[lane][k] = calibration.built_entry(k);
    for (int j = 0; j < 4096; ++j) curve[j] = calibration.curve(j);
  }

  // the corrected value of both at the same inputs
  double sum = 0.0;
  int count = 0;
  for (double input = 150.0; input < 3945.0; input += 0.37) {
    std::array<int, 2> code{};
    for (int lane = 0; lane < 2; ++lane) {
      bool overrange = false;
      source.convert(lane, input, code[lane], overrange);
    }
    sum += absolute[0][code[0]] - absolute[1][code[1]];
    ++count;
  }
  review.equal_input_milli = static_cast<int>(std::lround(sum / count / 16.0 * 1000.0));

  // relative calibration of sub-ADC 0 through the curve, and through the identity for contrast
  for (int pass = 0; pass < 2; ++pass) {
    ost::Model calibration;
    calibration.limits().inl = 0xFFFF;
    calibration.limits().dist = 0xFFFF;
    if (pass == 0) calibration.set_curve(curve);
    load_counts(calibration, 0, user[0]);
    load_counts(calibration, 1, user_mix);
    calibration.set_counts(kExactTotal, 0);
    review.result = calibration.solve_loaded(0);
    if (review.result != ost::kResultOk) return;
    double shift = 0.0;
    int peak = 0;
    const int first = calibration.stats().k_lo + 50;
    const int last = calibration.stats().k_hi - 50;
    for (int k = first; k <= last; ++k) {
      shift += calibration.built_entry(k) - absolute[0][k];
      peak = std::max(peak, std::abs(calibration.built_entry(k) - absolute[0][k]));
    }
    if (pass == 0) review.relative_peak_milli = peak * 1000 / 16;
    const int milli = static_cast<int>(std::lround(shift / (last - first + 1) / 16.0 * 1000.0));
    (pass == 0 ? review.relative_milli : review.identity_milli) = milli;
  }
  review.done = true;
}

}  // namespace

extern "C" {

// 0: mean difference of sub-ADCs 0 and 1 at equal inputs, 1: relative minus absolute table of
// sub-ADC 0 through the curve, 2: the same through the identity curve, 3: the largest difference
// through the curve, all in 1/1000 LSB; 4: the result code of the case
int model_review_offset(int quantity) {
  if (!review.done && review.result < 0) run_review();
  switch (quantity) {
    case 0: return review.equal_input_milli;
    case 1: return review.relative_milli;
    case 2: return review.identity_milli;
    case 3: return review.relative_peak_milli;
    default: return review.done ? ost::kResultOk : review.result;
  }
}

}  // extern "C"
