#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <memory>
#include <vector>

#include "../../model/ost_model.h"
#include "../../model/ost_plant.h"
#include "../model/ost_skew_model.h"
#include "svdpi.h"

namespace {

constexpr int kLanes = ost::kModelLanes;
constexpr int kCodeWidth = 12;
constexpr int64_t kSweepCycles = ost::kTableWords;
constexpr int kInlUserBits = 1 + 16 + kLanes;

ost::Plant plant;
ost::Model inl;
ost::Random draws(1);
std::unique_ptr<ost_skew::Model> skew;
ost_skew::PortsOut skew_expected;

// INL engine state as the testbench sees it
int64_t cycle = 0;
int64_t init_cycle = 0;
bool in_reset = true;

// the INL model's word in the current cycle, which is the skew calibrator's input
bool link_valid = false;
std::array<uint16_t, kLanes> link_data{};
uint64_t link_user = 0;

uint16_t entry_of(double value) {
  const double scaled = std::round(16.0 * value);
  return static_cast<uint16_t>(std::clamp(scaled, 0.0, 65535.0));
}

}  // namespace

extern "C" {

// A shared seed gives the plant's lanes and signal, the traffic and the skew model.
void chain_open(int seed, int slots, int half_taps) {
  plant.configure(kLanes, kCodeWidth);
  inl.configure(kLanes, kCodeWidth);
  plant.reset(static_cast<uint64_t>(seed) * 0x100000001B3ull + 11);
  draws.seed(static_cast<uint64_t>(seed) ^ 0x2545F4914F6CDD1Dull);

  for (int lane = 0; lane < kLanes; ++lane) {
    plant.set_random_inl(lane, 1.5, lane % 4 == 1);
    plant.set_offset(lane, 0.4 * (2.0 * draws.uniform() - 1.0));
    plant.set_gain(lane, 1.0 + 0.002 * (2.0 * draws.uniform() - 1.0));
  }
  plant.set_noise(0.35);

  // tones away from every multiple of fs/16, peaks well inside the code range
  ost::Signal signal;
  signal.kind = ost::kSignalMultiTone;
  signal.center = 2047.5 + 40.0 * (2.0 * draws.uniform() - 1.0);
  signal.amplitude = 1500.0;
  signal.tones = 5;
  for (int i = 0; i < signal.tones; ++i) {
    signal.tone_frequency[i] = 0.0113 + 0.0517 * i + 0.004 * draws.uniform();
    signal.tone_phase[i] = 2.0 * M_PI * draws.uniform();
  }
  plant.set_signal(signal);

  ost_skew::ModelConfig config;
  config.slots = slots;
  config.half_taps = half_taps;
  config.tuser_w = kInlUserBits;
  skew.reset(new ost_skew::Model(config));

  cycle = 0;
  init_cycle = 0;
  in_reset = true;
  link_valid = false;
}

int chain_draw(int limit) {
  return limit <= 0 ? 0 : static_cast<int>(draws.below(static_cast<uint32_t>(limit)));
}

// next ADC word of the plant: 12 bits a lane, lane 0 lowest
void chain_plant_word(svBitVecVal* codes, int* overrange) {
  plant.step();
  for (int i = 0; i < (kLanes * kCodeWidth + 31) / 32; ++i) codes[i] = 0;
  *overrange = 0;
  for (int lane = 0; lane < kLanes; ++lane) {
    const uint64_t code = static_cast<uint64_t>(plant.code(lane));
    const int bit = lane * kCodeWidth;
    codes[bit / 32] |= static_cast<uint32_t>(code << (bit % 32));
    if (bit % 32 + kCodeWidth > 32) codes[bit / 32 + 1] |= static_cast<uint32_t>(code >> (32 - bit % 32));
    if (plant.overrange(lane)) *overrange |= 1 << lane;
  }
}

// Factory table of one sub-ADC: code k goes to the centre of its input interval.
int chain_factory_word(int lane, int word) {
  uint32_t value = 0;
  for (int half = 0; half < 2; ++half) {
    const int k = 2 * word + half;
    double centre = k;
    if (k > 0 && k < ost::kEntries - 1)
      centre = 0.5 * (plant.input_level(lane, k) + plant.input_level(lane, k + 1));
    value |= static_cast<uint32_t>(entry_of(centre)) << (16 * half);
  }
  return static_cast<int>(value);
}

// INL model, one cycle: the ADC port of the cycle in, the expected output word of the same cycle
// out. Returns the model's output status (0 when the DUT's marker is the expected one).
int chain_inl_cycle(int rst_n, int adc_valid, const svBitVecVal* codes, int overrange,
                    int boundary, int dut_marker) {
  int status = 0;
  link_valid = false;
  if (!rst_n) {
    if (!in_reset) inl.reset();
    in_reset = true;
    init_cycle = 0;
    ++cycle;
    return 0;
  }
  in_reset = false;

  if (inl.pending() > 0 && inl.oldest_cycle() + 6 == cycle) {
    status = inl.output(cycle, dut_marker != 0);
    const bool marker =
        status == ost::kOutputMissingMarker ? true : (status == ost::kOutputOk ? dut_marker != 0 : false);
    link_valid = true;
    link_user = marker ? 1u : 0u;
    link_user |= static_cast<uint64_t>(inl.expected_generation() & 0xFFFF) << 1;
    for (int slot = 0; slot < kLanes; ++slot) {
      link_data[slot] = static_cast<uint16_t>(inl.expected_slot(slot));
      link_user |= static_cast<uint64_t>(inl.expected_slot_overrange(slot) & 1) << (17 + slot);
    }
  }

  if (init_cycle >= kSweepCycles) {
    if (adc_valid) {
      std::array<uint16_t, kLanes> raw{};
      for (int lane = 0; lane < kLanes; ++lane) {
        const int bit = lane * kCodeWidth;
        uint64_t pair = codes[bit / 32];
        if (bit / 32 + 1 < (kLanes * kCodeWidth + 31) / 32)
          pair |= static_cast<uint64_t>(codes[bit / 32 + 1]) << 32;
        raw[lane] = static_cast<uint16_t>((pair >> (bit % 32)) & ((1u << kCodeWidth) - 1));
      }
      inl.take(cycle, raw, static_cast<uint16_t>(overrange), boundary != 0);
    } else {
      inl.idle_cycle(cycle, boundary != 0);
    }
  }
  ++init_cycle;
  ++cycle;
  return status;
}

// the INL model's word of this cycle, as the skew calibrator takes it
int chain_link_valid() { return link_valid ? 1 : 0; }
void chain_link_word(svBitVecVal* data, svBitVecVal* user) {
  for (int i = 0; i < 8; ++i) data[i] = 0;
  for (int slot = 0; slot < kLanes; ++slot)
    data[slot / 2] |= static_cast<uint32_t>(link_data[slot]) << (16 * (slot % 2));
  user[0] = static_cast<uint32_t>(link_user);
  user[1] = static_cast<uint32_t>(link_user >> 32);
}

long long chain_inl_init_cycle() { return init_cycle; }

// host side of the INL engine
int chain_inl_spare() { return inl.spare(); }
int chain_inl_generation() { return inl.generation(); }
int chain_inl_commits() { return inl.commits(); }
int chain_inl_host_write(int table, int word, int data) {
  return inl.host_write(table, word, static_cast<uint32_t>(data)) ? 1 : 0;
}
void chain_inl_command(int kind, int lane, long long command_cycle) {
  inl.schedule_command(kind, lane, 0, 0, command_cycle);
}
int chain_inl_command_result() { return inl.command_result(); }

// skew model, one cycle, the INL model's word on its stream input
void chain_skew_cycle(int rst_n, int boundary, int psel, int penable, int pwrite, int paddr,
                      int pwdata, int* out_valid, svBitVecVal* out_data, svBitVecVal* out_user,
                      int* out_ready, int* out_slverr, int* out_read_done, int* out_irq) {
  ost_skew::PortsIn in;
  in.rst_n = rst_n != 0;
  in.valid = link_valid;
  in.data.assign(link_data.begin(), link_data.end());
  in.user = {static_cast<uint32_t>(link_user), static_cast<uint32_t>(link_user >> 32)};
  in.boundary = boundary != 0;
  in.psel = psel != 0;
  in.penable = penable != 0;
  in.pwrite = pwrite != 0;
  in.paddr = static_cast<uint32_t>(paddr);
  in.pwdata = static_cast<uint32_t>(pwdata);
  skew->cycle(in, skew_expected);

  *out_valid = skew_expected.valid ? 1 : 0;
  for (int i = 0; i < 8; ++i) out_data[i] = 0;
  for (size_t slot = 0; slot < skew_expected.data.size(); ++slot)
    out_data[slot / 2] |= static_cast<uint32_t>(skew_expected.data[slot]) << (16 * (slot % 2));
  for (int i = 0; i < 2; ++i)
    out_user[i] = i < static_cast<int>(skew_expected.user.size()) ? skew_expected.user[i] : 0;
  *out_ready = skew_expected.ready ? 1 : 0;
  *out_slverr = skew_expected.slverr ? 1 : 0;
  *out_read_done = skew_expected.read_done ? 1 : 0;
  *out_irq = skew_expected.irq ? 1 : 0;
}

int chain_skew_read_match(int prdata) {
  for (uint32_t value : skew_expected.read_values)
    if (value == static_cast<uint32_t>(prdata)) return 1;
  return 0;
}

int chain_skew_read_expected() {
  return skew_expected.read_values.empty() ? 0 : static_cast<int>(skew_expected.read_values.front());
}

long long chain_skew_out_index() { return static_cast<long long>(skew_expected.word_index); }

int chain_skew_armed() { return skew->armed() ? 1 : 0; }
int chain_skew_update_busy() { return skew->update_busy() ? 1 : 0; }
long long chain_skew_cycles_to_result() { return skew->cycles_to_result(); }
int chain_skew_generation() { return static_cast<int>(skew->generation()); }
long long chain_skew_commits() { return static_cast<long long>(skew->commits()); }
int chain_skew_results() { return static_cast<int>(skew->results().size()); }
int chain_skew_result(int index) { return static_cast<int>(skew->results()[index].code); }
int chain_skew_param(int set, int kind, int slot) {
  const ost_skew::ParamSet& params =
      set == 0 ? skew->live() : (set == 1 ? skew->pending() : skew->previous());
  return params.kind(kind)[slot];
}
int chain_skew_reg(int addr) { return static_cast<int>(skew->reg(static_cast<uint32_t>(addr))); }

}  // extern "C"
