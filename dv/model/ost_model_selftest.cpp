#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>

#include "ost_model.h"
#include "ost_plant.h"

namespace {

int failures = 0;

void check(bool condition, const char* what, long long got, long long expected) {
  if (condition) return;
  std::printf("FAIL %s: got %lld, expected %lld\n", what, got, expected);
  ++failures;
}

#define CHECK_EQ(got, expected)                                          \
  do {                                                                   \
    const long long got_value = static_cast<long long>(got);             \
    const long long expected_value = static_cast<long long>(expected);   \
    check(got_value == expected_value, #got, got_value, expected_value); \
  } while (0)

void clear_hist(ost::Model& model) {
  for (int bin = 0; bin < ost::kEntries; ++bin) {
    model.set_hist(0, bin, 0);
    model.set_hist(1, bin, 0);
  }
}

void fill(ost::Model& model, int select, int first, int last, uint32_t count) {
  for (int bin = first; bin <= last; ++bin) model.set_hist(select, bin, count);
}

void lfsr_cases() {
  CHECK_EQ(ost::lfsr_next(0xACE1), 0x59C3);
  CHECK_EQ(ost::lfsr_next(0x59C3), 0xB387);
  CHECK_EQ(ost::lfsr_next(0xB387), 0x670F);
  CHECK_EQ(ost::lfsr_next(0x0001), 0x0002);
  CHECK_EQ(ost::lfsr_next(0x8000), 0x0001);
  CHECK_EQ(ost::lfsr_next(0x2000), 0x4001);
  CHECK_EQ(ost::lfsr_next(0x0400), 0x0801);
}

void fraction_cases() {
  CHECK_EQ(ost::match_fraction(3, 2), 786432);
  CHECK_EQ(ost::match_fraction(0, 2), 0);
  CHECK_EQ(ost::match_fraction(1, 3), 174762);
  CHECK_EQ(ost::match_fraction(5, 3), 873813);
  CHECK_EQ(ost::match_fraction(8589934591ull, 4294967295ull), 1048575);
  CHECK_EQ(ost::match_fraction(4294967295ull, 4294967295ull), 524288);
}

void curve_cases() {
  std::vector<int32_t> curve(ost::kEntries, 0);
  CHECK_EQ(ost::curve_entry(curve, false, 100, 0), 1592);
  CHECK_EQ(ost::curve_entry(curve, false, 100, 1u << 19), 1600);
  CHECK_EQ(ost::curve_entry(curve, false, 100, 1048575), 1608);
  CHECK_EQ(ost::curve_entry(curve, false, 0, 0), 0);
  CHECK_EQ(ost::curve_entry(curve, false, 0, 1u << 19), 0);
  CHECK_EQ(ost::curve_entry(curve, false, 4095, 1048575), 65528);
  curve[5] = 100;
  curve[6] = 150;
  CHECK_EQ(ost::curve_entry(curve, true, 5, 1u << 19), 63);
  curve[7] = 120;
  CHECK_EQ(ost::curve_entry(curve, true, 6, 1u << 19), 75);
  curve[8] = -40;
  curve[9] = -8;
  CHECK_EQ(ost::curve_entry(curve, true, 8, 0), 0);
  curve[4095] = 131000;
  CHECK_EQ(ost::curve_entry(curve, true, 4095, 1u << 19), 65508);
}

void statistics_cases() {
  ost::Model model;
  model.limits().min_span = 4;

  clear_hist(model);
  fill(model, 0, 100, 109, 10);
  fill(model, 1, 100, 109, 10);
  model.set_counts(100, 0);
  CHECK_EQ(model.statistics(), ost::kResultOk);
  CHECK_EQ(model.stats().k_lo, 101);
  CHECK_EQ(model.stats().k_hi, 108);
  CHECK_EQ(model.stats().width_r, 10);
  model.limits().min_span = 256;
  CHECK_EQ(model.statistics(), ost::kResultAmplitudeLow);
  model.limits().min_span = 4;

  model.set_counts(100, 1);
  CHECK_EQ(model.statistics(), ost::kResultClipping);
  model.set_counts(100, 0);

  // an empty bin also moves the cumulative counts, so open the distance limit
  model.set_hist(0, 105, 0);
  CHECK_EQ(model.statistics(), ost::kResultToneLocked);
  model.limits().dist = 0xFFFF;
  CHECK_EQ(model.statistics(), ost::kResultMissingCode);
  model.set_hist(0, 105, 10);
  model.limits().min_bin = 11;
  CHECK_EQ(model.statistics(), ost::kResultLowBinCount);
  model.limits().min_bin = 1;
  model.limits().dist = 0x0800;

  // one code shifted gives dist 10 of N = 100
  clear_hist(model);
  fill(model, 0, 101, 110, 10);
  fill(model, 1, 100, 109, 10);
  CHECK_EQ(model.statistics(), ost::kResultToneLocked);
  CHECK_EQ(model.stats().dist, 10);
  model.limits().dist = 0x1999;
  CHECK_EQ(model.statistics(), ost::kResultToneLocked);
  model.limits().dist = 0x199A;
  CHECK_EQ(model.statistics(), ost::kResultOk);

  // tails of t = 9 counts at N = 10006 move the span in past the sparse ends
  clear_hist(model);
  fill(model, 0, 100, 102, 1);
  fill(model, 0, 103, 1102, 10);
  fill(model, 0, 1103, 1105, 1);
  fill(model, 1, 100, 1105, 10);
  model.set_counts(10006, 0);
  model.limits().dist = 0xFFFF;
  CHECK_EQ(model.statistics(), ost::kResultOk);
  CHECK_EQ(model.stats().tail, 9);
  CHECK_EQ(model.stats().k_lo, 104);
  CHECK_EQ(model.stats().k_hi, 1101);
  model.limits().tail = 0;
  CHECK_EQ(model.statistics(), ost::kResultOk);
  CHECK_EQ(model.stats().tail, 1);
  CHECK_EQ(model.stats().k_lo, 101);
  CHECK_EQ(model.stats().k_hi, 1104);
  model.limits().tail = 0x8000;
  CHECK_EQ(model.statistics(), ost::kResultAmplitudeLow);
  model.limits().tail = 0x0040;
  model.limits().dist = 0x0800;

  // a lone occupied code leaves an empty span
  clear_hist(model);
  model.set_hist(0, 700, 16);
  fill(model, 1, 100, 109, 10);
  model.set_counts(16, 0);
  CHECK_EQ(model.statistics(), ost::kResultAmplitudeLow);
}

void build_cases() {
  ost::Model model;
  model.limits().min_span = 1;
  model.limits().dist = 0xFFFF;

  // equal histograms keep the identity
  clear_hist(model);
  fill(model, 0, 100, 109, 10);
  fill(model, 1, 100, 109, 10);
  model.set_counts(100, 0);
  CHECK_EQ(model.statistics(), ost::kResultOk);
  CHECK_EQ(model.build(3), ost::kResultOk);
  for (int code : {0, 100, 101, 105, 108, 109, 4095}) CHECK_EQ(model.built_entry(code), 16 * code);

  // target one code high maps onto 16(k - 1)
  clear_hist(model);
  fill(model, 0, 101, 110, 10);
  fill(model, 1, 100, 109, 10);
  CHECK_EQ(model.statistics(), ost::kResultOk);
  CHECK_EQ(model.build(3), ost::kResultOk);
  CHECK_EQ(model.built_entry(0), 0);
  CHECK_EQ(model.built_entry(1), 0);
  CHECK_EQ(model.built_entry(102), 1616);
  CHECK_EQ(model.built_entry(109), 1728);
  CHECK_EQ(model.built_entry(2000), 31984);
  CHECK_EQ(model.built_entry(4095), 65504);

  // centre on the lower edge of its reference bin
  clear_hist(model);
  fill(model, 0, 50, 52, 4);
  fill(model, 1, 50, 51, 6);
  model.set_counts(12, 0);
  CHECK_EQ(model.statistics(), ost::kResultOk);
  CHECK_EQ(model.build(0), ost::kResultOk);
  CHECK_EQ(model.new_entry(51), 808);
  CHECK_EQ(model.built_entry(0), 0);
  CHECK_EQ(model.built_entry(1), 8);
  CHECK_EQ(model.built_entry(50), 792);
  CHECK_EQ(model.built_entry(51), 808);
  CHECK_EQ(model.built_entry(52), 824);
  CHECK_EQ(model.built_entry(4095), 65512);

  // INL limit inside the span
  model.limits().inl = 7;
  CHECK_EQ(model.build(0), ost::kResultInlLimit);
  model.limits().inl = 8;
  CHECK_EQ(model.build(0), ost::kResultOk);
}

// install a host table with a dip into lane 0, through a marked word
void install_dip(ost::Model& model, int dip) {
  model.reset();
  CHECK_EQ(model.command_claim(), ost::kCommandOk);
  for (int word = 0; word < ost::kTableWords; ++word) {
    uint32_t low = 32 * word;
    uint32_t high = 32 * word + 16;
    if (2 * word + 1 == 3001) high = 16 * 3000 - dip;
    CHECK_EQ(model.host_write(16, word, low | (high << 16)), true);
  }
  CHECK_EQ(model.command_commit(0, 0, 10, 0), ost::kCommandOk);
  std::array<uint16_t, ost::kModelLanes> codes{};
  codes[0] = 3001;
  model.take(12, codes, 0, false);
  CHECK_EQ(model.output(18, true), ost::kOutputOk);
  CHECK_EQ(model.expected_slot(0), 16 * 3000 - dip);
  CHECK_EQ(model.map(0), 16);
  CHECK_EQ(model.spare(), 0);
  CHECK_EQ(model.generation(), 1);
  CHECK_EQ(model.lane_generation(0), 1);
  CHECK_EQ(model.spare_state(), ost::kSparePrevious);
}

void clamp_cases() {
  ost::Model model;
  for (int dip : {4, 5}) {
    install_dip(model, dip);
    model.limits().min_span = 1;
    clear_hist(model);
    fill(model, 0, 100, 109, 10);
    fill(model, 1, 100, 109, 10);
    model.set_counts(100, 0);
    CHECK_EQ(model.statistics(), ost::kResultOk);
    const int result = model.build(0);
    if (dip == 4) {
      CHECK_EQ(result, ost::kResultOk);
      CHECK_EQ(model.built_entry(3000), 48000);
      CHECK_EQ(model.built_entry(3001), 48000);
      CHECK_EQ(model.built_entry(3002), 48032);
    } else {
      CHECK_EQ(result, ost::kResultNonMonotonic);
    }
  }
}

void path_cases() {
  ost::Model model;

  // reference lanes from the seed, record of four words
  for (int n = 0; n < 4; ++n) {
    std::array<uint16_t, ost::kModelLanes> codes{};
    for (int lane = 0; lane < ost::kModelLanes; ++lane) codes[lane] = 100 * n + lane;
    model.take(2048 + n, codes, n == 2 ? 1u << 5 : 0, false);
  }
  CHECK_EQ(model.accumulate(0, 2, 5, 0xACE1), true);
  CHECK_EQ(model.hist_bin(1, 1), 1);
  CHECK_EQ(model.hist_bin(1, 103), 1);
  CHECK_EQ(model.hist_bin(1, 207), 1);
  CHECK_EQ(model.hist_bin(1, 315), 1);
  CHECK_EQ(model.hist_bin(1, 0), 0);
  CHECK_EQ(model.hist_bin(0, 5), 1);
  CHECK_EQ(model.hist_bin(0, 305), 1);
  CHECK_EQ(model.stats().overrange, 1);
  CHECK_EQ(model.stats().accepted, 4);
  CHECK_EQ(model.accumulate(1, 2, 5, 0xACE1), false);

  // order and overrange handling reach the output slots
  model.reset();
  model.set_overrange_mode(1);
  std::array<uint8_t, ost::kModelLanes> reversed{};
  for (int slot = 0; slot < ost::kModelLanes; ++slot) reversed[slot] = 15 - slot;
  CHECK_EQ(model.order_apply(reversed, 2050), true);
  std::array<uint16_t, ost::kModelLanes> codes{};
  for (int lane = 0; lane < ost::kModelLanes; ++lane) codes[lane] = 4095 - 200 * lane;
  codes[3] = 0x7FF;
  model.take(2049, codes, (1u << 2) | (1u << 3), false);
  model.take(2050, codes, (1u << 2) | (1u << 3), false);
  CHECK_EQ(model.output(2055, false), ost::kOutputOk);
  CHECK_EQ(model.output_latency(), 6);
  CHECK_EQ(model.expected_slot(2), 65520);
  CHECK_EQ(model.expected_slot(3), 0);
  CHECK_EQ(model.expected_slot(0), 65520);
  CHECK_EQ(model.expected_slot_overrange(2), 1);
  CHECK_EQ(model.output(2056, false), ost::kOutputOk);
  CHECK_EQ(model.expected_slot(13), 65520);
  CHECK_EQ(model.expected_slot(12), 0);
  CHECK_EQ(model.expected_slot(15), 65520);
  CHECK_EQ(model.expected_slot(0), 16 * (4095 - 3000));
  CHECK_EQ(model.expected_slot_overrange(13), 1);

  // an OVR_CTRL.MODE write acts from the word of its access phase on
  model.reset();
  model.schedule_overrange_mode(1, 2050);
  codes.fill(0x900);
  model.take(2048, codes, 1u << 5, false);
  model.take(2049, codes, 1u << 5, false);
  model.take(2050, codes, 1u << 5, false);
  model.schedule_overrange_mode(0, 2052);
  model.take(2051, codes, 1u << 5, false);
  model.take(2052, codes, 1u << 5, false);
  CHECK_EQ(model.output(2054, false), ost::kOutputOk);
  CHECK_EQ(model.expected_slot(5), 16 * 0x900);
  CHECK_EQ(model.output(2055, false), ost::kOutputOk);
  CHECK_EQ(model.expected_slot(5), 16 * 0x900);
  CHECK_EQ(model.output(2056, false), ost::kOutputOk);
  CHECK_EQ(model.expected_slot(5), 65520);
  CHECK_EQ(model.output(2057, false), ost::kOutputOk);
  CHECK_EQ(model.expected_slot(5), 65520);
  CHECK_EQ(model.output(2058, false), ost::kOutputOk);
  CHECK_EQ(model.expected_slot(5), 16 * 0x900);
  CHECK_EQ(model.expected_slot_overrange(2), 0);
  CHECK_EQ(model.output(2057, false), ost::kOutputNoWord);
  std::array<uint8_t, ost::kModelLanes> twice = reversed;
  twice[0] = twice[1];
  CHECK_EQ(model.order_apply(twice, 3000), false);

  // boundary policy: a pulse without a word is remembered
  model.reset();
  CHECK_EQ(model.command_claim(), ost::kCommandOk);
  CHECK_EQ(model.command_commit(4, 1, 100, 0), ost::kCommandOk);
  CHECK_EQ(model.command_commit(4, 1, 100, 0), ost::kCommandNotAllowed);
  codes.fill(7);
  model.take(99, codes, 0, true);
  model.take(100, codes, 0, false);
  model.idle_cycle(101, true);
  model.take(102, codes, 0, false);
  model.take(103, codes, 0, false);
  CHECK_EQ(model.output(105, false), ost::kOutputOk);
  CHECK_EQ(model.output(106, false), ost::kOutputOk);
  CHECK_EQ(model.output(108, false), ost::kOutputMissingMarker);
  CHECK_EQ(model.output(109, false), ost::kOutputOk);

  // boundary timeout selects the first word at arm + T
  model.reset();
  CHECK_EQ(model.command_claim(), ost::kCommandOk);
  CHECK_EQ(model.command_commit(4, 1, 100, 5), ost::kCommandOk);
  for (int cycle = 100; cycle < 110; ++cycle) model.take(cycle, codes, 0, false);
  for (int cycle = 100; cycle < 105; ++cycle) CHECK_EQ(model.output(cycle + 6, false), ost::kOutputOk);
  CHECK_EQ(model.output(111, true), ost::kOutputOk);
  CHECK_EQ(model.commit_index(), 5);
  CHECK_EQ(model.expected_generation(), 1);
  CHECK_EQ(model.timeout_alone(), true);
  CHECK_EQ(model.output(112, true), ost::kOutputUnexpectedMarker);

  // a pulse remembered before the timeout: selected for both reasons, not the timeout alone
  model.reset();
  CHECK_EQ(model.command_claim(), ost::kCommandOk);
  CHECK_EQ(model.command_commit(4, 1, 100, 5), ost::kCommandOk);
  model.idle_cycle(101, true);
  for (int cycle = 102; cycle < 106; ++cycle) model.idle_cycle(cycle, false);
  model.take(106, codes, 0, false);
  CHECK_EQ(model.output(112, true), ost::kOutputOk);
  CHECK_EQ(model.timeout_alone(), false);

  // the word of cycle 204 is selected in cycle 205, so a cancel there loses and one in 204 wins
  for (int offset = 0; offset < 2; ++offset) {
    model.reset();
    CHECK_EQ(model.command_claim(), ost::kCommandOk);
    model.schedule_command(ost::kCommandCommit, 6, 1, 0, 200);
    model.take(199, codes, 0, false);
    CHECK_EQ(model.command_result(), -1);
    model.take(200, codes, 0, false);
    CHECK_EQ(model.command_result(), ost::kCommandOk);
    model.schedule_command(ost::kCommandCancel, 0, 0, 0, 205 - offset);
    model.take(203, codes, 0, false);
    model.take(204, codes, 0, true);
    CHECK_EQ(model.armed_selected(), offset == 0);
    CHECK_EQ(model.spare_state(), offset == 0 ? ost::kSpareArmed : ost::kSpareHost);
    model.take(205, codes, 0, false);
    CHECK_EQ(model.command_result(), offset == 0 ? ost::kCommandNotAllowed : ost::kCommandOk);
    CHECK_EQ(model.armed(), false);
    CHECK_EQ(model.spare_state(), offset == 0 ? ost::kSparePrevious : ost::kSpareHost);
    CHECK_EQ(model.generation(), offset == 0 ? 1 : 0);
    CHECK_EQ(model.map(6), offset == 0 ? 16 : 6);
  }

  // the map, the spare and the generation change at the end of the selection cycle, and the
  // output takes the new map up at the marked word
  model.reset();
  CHECK_EQ(model.command_claim(), ost::kCommandOk);
  model.schedule_command(ost::kCommandCommit, 2, 0, 0, 400);
  model.take(399, codes, 0, false);
  model.take(400, codes, 0, false);
  CHECK_EQ(model.spare_state(), ost::kSpareArmed);
  model.take(401, codes, 0, false);
  CHECK_EQ(model.spare_state(), ost::kSparePrevious);
  CHECK_EQ(model.spare(), 2);
  CHECK_EQ(model.map(2), 16);
  CHECK_EQ(model.generation(), 1);
  CHECK_EQ(model.commit_index(), 1);
  CHECK_EQ(model.commits(), 0);
  CHECK_EQ(model.output(405, false), ost::kOutputOk);
  CHECK_EQ(model.expected_generation(), 0);
  CHECK_EQ(model.output(406, true), ost::kOutputOk);
  CHECK_EQ(model.expected_generation(), 1);
  CHECK_EQ(model.commits(), 1);
  CHECK_EQ(model.output(407, false), ost::kOutputOk);
  CHECK_EQ(model.expected_generation(), 1);

  // a pulse in the arming cycle without a word selects the next word
  model.reset();
  CHECK_EQ(model.command_claim(), ost::kCommandOk);
  model.schedule_command(ost::kCommandCommit, 6, 1, 0, 300);
  model.idle_cycle(300, true);
  model.take(301, codes, 0, false);
  CHECK_EQ(model.armed_selected(), true);

  // spare states and commands
  model.reset();
  CHECK_EQ(model.command_release(), ost::kCommandNotAllowed);
  CHECK_EQ(model.command_revert(0, 0, 0), ost::kCommandNotAllowed);
  CHECK_EQ(model.command_discard(), ost::kCommandNotAllowed);
  CHECK_EQ(model.command_commit(1, 0, 0, 0), ost::kCommandNotAllowed);
  CHECK_EQ(model.host_write(3, 0, 0), false);
  CHECK_EQ(model.host_write(16, 0, 0x00100000), true);
  CHECK_EQ(model.spare_state(), ost::kSpareHost);
  CHECK_EQ(model.command_commit(1, 0, 50, 0), ost::kCommandOk);
  CHECK_EQ(model.host_write(16, 0, 0), false);
  CHECK_EQ(model.command_cancel(), ost::kCommandOk);
  CHECK_EQ(model.spare_state(), ost::kSpareHost);
  CHECK_EQ(model.command_release(), ost::kCommandOk);
  CHECK_EQ(model.spare_state(), ost::kSpareFree);

  // calibration reset: the spare by its content
  model.reset();
  model.arm_build(2, 1);
  CHECK_EQ(model.command_cancel(), ost::kCommandOk);
  CHECK_EQ(model.spare_state(), ost::kSpareReady);
  CHECK_EQ(model.command_commit(3, 1, 400, 0), ost::kCommandNotAllowed);
  CHECK_EQ(model.command_commit(2, 1, 400, 0), ost::kCommandOk);
  model.calibration_reset();
  CHECK_EQ(model.spare_state(), ost::kSpareFree);
  CHECK_EQ(model.armed(), false);
  model.arm_build(5, 1);
  CHECK_EQ(model.command_cancel(), ost::kCommandOk);
  model.calibration_reset();
  CHECK_EQ(model.spare_state(), ost::kSpareFree);
  CHECK_EQ(model.command_claim(), ost::kCommandOk);
  CHECK_EQ(model.command_commit(7, 0, 500, 0), ost::kCommandOk);
  model.calibration_reset();
  CHECK_EQ(model.spare_state(), ost::kSpareHost);
  CHECK_EQ(model.map(7), 7);
}

void plant_cases() {
  ost::Plant plant;
  plant.reset(3);
  int code = 0;
  bool overrange = false;
  plant.convert(0, 1000.2, code, overrange);
  CHECK_EQ(code, 1000);
  plant.convert(0, 999.6, code, overrange);
  CHECK_EQ(code, 1000);
  plant.convert(0, 4200.0, code, overrange);
  CHECK_EQ(code, 4095);
  CHECK_EQ(overrange, true);
  plant.convert(0, -3.0, code, overrange);
  CHECK_EQ(code, 0);
  CHECK_EQ(overrange, true);
  plant.set_offset(1, 2.0);
  plant.convert(1, 1000.2, code, overrange);
  CHECK_EQ(code, 1002);
  plant.set_random_inl(2, 3.0, true);
  CHECK_EQ(plant.adc(2).inl_peak <= 3.0 + 1e-9, true);
  for (int k = 2; k < ost::kCodes; ++k)
    if (plant.adc(2).level[k] < plant.adc(2).level[k - 1] + 0.3 - 1e-9) {
      CHECK_EQ(k, -1);
      break;
    }
}

void absolute_arithmetic_cases() {
  CHECK_EQ(ost::cosine_entry(0), 1048576);
  CHECK_EQ(ost::cosine_entry(1), 1048575);
  CHECK_EQ(ost::cosine_entry(512), 741455);
  CHECK_EQ(ost::cosine_entry(683), 523824);
  CHECK_EQ(ost::cosine_entry(1023), 1608);
  CHECK_EQ(ost::cosine_entry(1024), 0);

  CHECK_EQ(ost::phase_quotient(0, 1000), 0);
  CHECK_EQ(ost::phase_quotient(1000, 1000), 1048576);
  CHECK_EQ(ost::phase_quotient(1, 3), 349525);
  CHECK_EQ(ost::phase_quotient(0xFFFFFFFFull, 0x100000000ull), 1048575);
  CHECK_EQ(ost::phase_quotient(1001, 1000), 1048576);
  CHECK_EQ(ost::phase_quotient(0x1FFFFFFFFull, 0x100000000ull), 1048576);

  CHECK_EQ(ost::unit_level(0), -1048576);
  CHECK_EQ(ost::unit_level(1048576), 1048576);
  CHECK_EQ(ost::unit_level(524288), 0);
  CHECK_EQ(ost::unit_level(1000), -1048572);
  CHECK_EQ(ost::unit_level(700000), 526869);

  CHECK_EQ(ost::endpoint_gain(1 << 21), 524288);
  CHECK_EQ(ost::endpoint_gain((1 << 21) - 1), 524288);
  CHECK_EQ(ost::endpoint_gain((1 << 20) + 1), 1048575);

  CHECK_EQ(ost::level_fraction(1 << 21, 524288), 4094 * 1024);
  CHECK_EQ(ost::level_fraction(1, 524288), 1);
  CHECK_EQ(ost::level_fraction(-1, 524288), -2);
  CHECK_EQ(ost::level_fraction(0, 524288), 0);

  CHECK_EQ(ost::absolute_entry(-1024, 0), 0);
  CHECK_EQ(ost::absolute_entry(0, 1024), 16);
  CHECK_EQ(ost::absolute_entry(1023, 2048), 32);
  CHECK_EQ(ost::absolute_entry(-2000, -1900), 0);
  CHECK_EQ(ost::absolute_entry(5000000, 5000000), 65535);

  CHECK_EQ(ost::curve_level(0), 16);
  CHECK_EQ(ost::curve_level(1024), 48);
  CHECK_EQ(ost::curve_level(-17), 15);
  CHECK_EQ(ost::curve_level(-16), 16);
}

// code density of a noiseless sine through levels k - 0.5 + offset, rounded on the cumulative
void sine_hist(ost::Model& model, int select, double offset, double amplitude, uint64_t total) {
  auto below = [&](double level) {
    const double x = std::clamp((level - 2047.5) / amplitude, -1.0, 1.0);
    return static_cast<uint64_t>(std::llround(total * (0.5 + std::asin(x) / M_PI)));
  };
  uint64_t previous = 0;
  for (int k = 0; k < ost::kEntries; ++k) {
    const uint64_t through = k < ost::kEntries - 1 ? below(k + 0.5 + offset) : total;
    model.set_hist(select, k, static_cast<uint32_t>(through - previous));
    previous = through;
  }
}

void absolute_build_cases() {
  ost::Model model;
  model.limits().clip = 0xFFFF;

  // a sine 1% over full scale through ideal levels gives the identity within one step
  const uint64_t total = uint64_t{1} << 30;
  sine_hist(model, 0, 0.0, 2068.0, total);
  sine_hist(model, 1, 0.0, 2068.0, total);
  model.set_counts(total, 0);
  CHECK_EQ(model.statistics(true), ost::kResultOk);
  CHECK_EQ(model.stats().u1 < -1000000, true);
  CHECK_EQ(model.build_absolute(), ost::kResultOk);
  CHECK_EQ(model.target_level(1), 0);
  CHECK_EQ(std::abs(model.target_level(4095) - 4094 * 1024) <= 8, true);
  CHECK_EQ(std::abs(model.target_level(2048) - 2047 * 1024) <= 8, true);
  int worst = 0;
  for (int k = 0; k < ost::kEntries; ++k)
    worst = std::max(worst, std::abs(model.built_entry(k) - 16 * k));
  CHECK_EQ(worst <= 1, true);
  model.curve_pass();
  CHECK_EQ(model.curve(0), -16);
  CHECK_EQ(model.curve(1), 16);
  CHECK_EQ(model.curve(2048) - (32 * 2048 - 16), 0);
  CHECK_EQ(model.curve_valid(), true);

  // a target 2 LSB above the ensemble lands 2 LSB up on the ensemble's scale
  sine_hist(model, 0, 2.0, 2068.0, total);
  CHECK_EQ(model.statistics(true), ost::kResultOk);
  CHECK_EQ(model.build_absolute(), ost::kResultOk);
  for (int code : {100, 1000, 2047, 3000, 4000})
    CHECK_EQ(std::abs(model.built_entry(code) - 16 * (code + 2)) <= 1, true);
  CHECK_EQ(model.built_entry(4095), 65535);

  // end bins below LIM_END of the record
  sine_hist(model, 0, 0.0, 2052.0, total);
  sine_hist(model, 1, 0.0, 2052.0, total);
  model.limits().end = 0x0140;
  CHECK_EQ(model.statistics(true), ost::kResultOk);
  model.limits().end = 0x0800;
  CHECK_EQ(model.statistics(true), ost::kResultAmplitudeLow);
  CHECK_EQ(model.statistics(false), ost::kResultOk);
  model.limits().end = 0x0140;

  // hard clipping: a third of the record in each end bin
  clear_hist(model);
  model.set_hist(0, 0, 3000);
  model.set_hist(1, 0, 3000);
  fill(model, 0, 1, 3000, 1);
  fill(model, 1, 1, 3000, 1);
  model.set_hist(0, 4095, 3000);
  model.set_hist(1, 4095, 3000);
  model.set_counts(9000, 0);
  model.limits().min_bin = 1;
  CHECK_EQ(model.statistics(true), ost::kResultClipping);
  CHECK_EQ(model.stats().d <= (1 << 20), true);
  model.set_hist(0, 0, 1500);
  model.set_hist(1, 0, 1500);
  model.set_hist(0, 4095, 1500);
  model.set_hist(1, 4095, 1500);
  model.set_counts(6000, 0);
  CHECK_EQ(model.statistics(true) != ost::kResultClipping, true);
  CHECK_EQ(model.stats().d > (1 << 20), true);

  // a curve from a reference 2 LSB low carries relative matches 2 LSB down
  sine_hist(model, 0, 0.0, 2068.0, total);
  sine_hist(model, 1, -2.0, 2068.0, total);
  model.set_counts(total, 0);
  CHECK_EQ(model.statistics(true), ost::kResultOk);
  model.curve_pass();
  CHECK_EQ(std::abs(model.curve(1000) - (32 * 1000 - 16)) <= 1, true);
  CHECK_EQ(model.command_curve_clear(true), ost::kCommandNotAllowed);
  CHECK_EQ(model.curve_valid(), true);
  CHECK_EQ(model.command_curve_clear(false), ost::kCommandOk);
  CHECK_EQ(model.curve_valid(), false);
  CHECK_EQ(model.curve(1000), 32 * 1000 - 16);
}

// guard window, LFSR on every valid word and the progress timer
void handshake_cases() {
  ost::Model model;
  std::array<uint16_t, ost::kModelLanes> codes{};
  for (int lane = 0; lane < ost::kModelLanes; ++lane) codes[lane] = 1000 + lane;
  for (int cycle = 0; cycle < 200; ++cycle) {
    model.take(cycle, codes, 0, false);
    model.ack_port(cycle, cycle >= 50 && cycle <= 150);
  }
  CHECK_EQ(model.ack_guard(65), false);
  CHECK_EQ(model.ack_guard(66), true);
  CHECK_EQ(model.ack_guard(134), true);
  CHECK_EQ(model.ack_guard(135), false);
  CHECK_EQ(model.accumulate_absolute(60, 6, 3, 0xACE1, INT64_MAX), true);
  CHECK_EQ(model.stats().eligible, 64);
  CHECK_EQ(model.record_words(), 70);
  CHECK_EQ(model.last_eligible_cycle(), 129);
  CHECK_EQ(model.hist_bin(0, 1003), 64);
  CHECK_EQ(model.accumulate_absolute(60, 7, 3, 0xACE1, INT64_MAX), false);
  CHECK_EQ(model.accumulate_absolute(60, 0, 3, 0xACE1, INT64_MAX), true);
  CHECK_EQ(model.hist_bin(1, 1009), 1);
  CHECK_EQ(model.progress_failure(10, 100, 60, 6), -1);
  CHECK_EQ(model.progress_failure(10, 74, 60, 6), 84);
  CHECK_EQ(model.progress_failure(10, 75, 60, 6), -1);
  CHECK_EQ(model.progress_failure(10, 0, 60, 6), -1);

  // a one-cycle glitch costs the 33 words around it
  ost::Model glitch;
  for (int cycle = 0; cycle < 200; ++cycle) {
    glitch.take(cycle, codes, 0, false);
    glitch.ack_port(cycle, cycle >= 50 && cycle <= 150 && cycle != 100);
  }
  CHECK_EQ(glitch.accumulate_absolute(60, 5, 3, 0xACE1, INT64_MAX), true);
  CHECK_EQ(glitch.record_words(), 71);
  CHECK_EQ(glitch.last_eligible_cycle(), 130);
  CHECK_EQ(glitch.accumulate_absolute(60, 6, 3, 0xACE1, INT64_MAX), false);
  CHECK_EQ(glitch.progress_failure(10, 30, 60, 6), 40);
  CHECK_EQ(glitch.progress_failure(60, 30, 60, 6), 131);
  CHECK_EQ(glitch.progress_failure(60, 40, 60, 6), 192);
  CHECK_EQ(glitch.accumulate_absolute(60, 6, 3, 0xACE1, 131), true);
  CHECK_EQ(glitch.stats().eligible, 18);
}

void absolute_plant_cases() {
  ost::Plant plant;
  plant.reset(5);
  plant.set_calibration_sine(2047.5, 2068.0, 1000, 0.0);
  CHECK_EQ(std::llround(plant.calibration_frequency() * 16e9), 33988750);
  plant.set_offset(3, 2.0);
  plant.set_gain(3, 1.001);
  CHECK_EQ(std::llround(plant.input_level(3, 1) * 1e6), std::llround((-1.5 - 2047.5) / 1.001 * 1e6 + 2047.5e6));
  plant.select_calibration(true);
  int overranges = 0;
  for (int word = 0; word < 4096; ++word) {
    plant.step();
    overranges += plant.overrange(0);
  }
  // about 8.8% of a sine 1% over full scale lies outside it
  CHECK_EQ(overranges > 300 && overranges < 420, true);
}

}  // namespace

uint32_t find_reset(const std::vector<ost::Register>& map, uint32_t offset, bool fields) {
  for (const ost::Register& reg : map)
    if (reg.offset == offset) return fields ? reg.fields : reg.reset;
  return 0xDEADBEEF;
}

void register_cases() {
  // production and small build
  const std::vector<ost::Register> full = ost::register_map(16, 12, 32);
  const std::vector<ost::Register> small = ost::register_map(4, 6, 32);
  CHECK_EQ(full.size(), 55u);
  CHECK_EQ(find_reset(full, 0x004, false), 0x20110C10);
  CHECK_EQ(find_reset(small, 0x004, false), 0x20050604);
  CHECK_EQ(find_reset(full, 0x01C, false), 0xFEDCBA98);
  CHECK_EQ(find_reset(small, 0x018, false), 0x3210);
  CHECK_EQ(find_reset(small, 0x01C, true), 0);
  CHECK_EQ(find_reset(full, 0x08C, false), 0x0F0E0D0C);
  CHECK_EQ(find_reset(small, 0x080, false), 0x03020100);
  CHECK_EQ(find_reset(small, 0x084, true), 0);
  CHECK_EQ(find_reset(small, 0x0A4, true), 0xFFFFFFFF);
  CHECK_EQ(find_reset(small, 0x0A8, true), 0);
  CHECK_EQ(find_reset(small, 0x044, false), 4);
  CHECK_EQ(find_reset(small, 0x044, true), 0x7F);
  CHECK_EQ(find_reset(full, 0x070, false), 0x00100000);
  CHECK_EQ(find_reset(small, 0x00C, false), 0xF);

  // refused field values
  CHECK_EQ(ost::register_refused(0x010, 9), true);
  CHECK_EQ(ost::register_refused(0x010, 0xFFFFFFE0 | 32), false);
  CHECK_EQ(ost::register_refused(0x010, 33), true);
  CHECK_EQ(ost::register_refused(0x014, 0xFFFF0000), true);
  CHECK_EQ(ost::register_refused(0x104, 16), false);
  CHECK_EQ(ost::register_refused(0x104, 0xE0 | 17), true);
  CHECK_EQ(ost::register_refused(0x104, 4, 4), false);
  CHECK_EQ(ost::register_refused(0x104, 5, 4), true);
  CHECK_EQ(ost::register_refused(0x008, 0x9), true);
  CHECK_EQ(ost::register_refused(0x008, 0x8), false);

  // a narrow bin saturates and the word goes into neither histogram
  ost::Model model;
  model.set_bin_width(3);
  std::array<uint16_t, ost::kModelLanes> codes{};
  codes.fill(40);
  for (int n = 0; n < 16; ++n) model.take(2048 + n, codes, 0, false);
  CHECK_EQ(model.accumulate(0, 4, 2, 0xACE1), true);
  CHECK_EQ(model.hist_bin(0, 40), 7);
  CHECK_EQ(model.hist_bin(1, 40), 7);
  CHECK_EQ(model.stats().accepted, 7);
  CHECK_EQ(model.stats().eligible, 16);
}

int main() {
  register_cases();
  lfsr_cases();
  fraction_cases();
  curve_cases();
  statistics_cases();
  build_cases();
  clamp_cases();
  path_cases();
  plant_cases();
  absolute_arithmetic_cases();
  absolute_build_cases();
  handshake_cases();
  absolute_plant_cases();
  if (failures) {
    std::printf("model self-test FAIL (%d)\n", failures);
    return EXIT_FAILURE;
  }
  std::printf("model self-test PASS\n");
  return EXIT_SUCCESS;
}
