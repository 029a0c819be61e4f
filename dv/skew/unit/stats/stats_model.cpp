// reference side of the statistics bench: the block accumulator of the model, one word at a time
#include <array>
#include <cstdint>

#include "../../model/ost_skew_arith.h"

namespace {

// Sensitivity sums with the slot pair stepping once a segment of N / (SLOTS/2) words. The model's
// accumulator still steps the pair every word, so the bench keeps these sums itself.
class SegmentSens {
 public:
  void prime(int slots, int block_log2, const uint16_t* out, const int32_t* e) {
    slots_ = slots;
    int slots_log2 = 0;
    while ((2 << slots_log2) <= slots) ++slots_log2;
    shift_ = block_log2 - (slots_log2 - 1);
    words_ = 0;
    sens_ = {};
    for (int s = 0; s < slots_; ++s) {
      last_v_[s] = ost_skew::operand_output(out[s]);
      last_e_[s] = ost_skew::operand_e(e[s]);
    }
  }

  void add(const uint16_t* out, const int32_t* d, const int32_t* e) {
    const int half = slots_ / 2;
    std::array<int64_t, ost_skew::kMaxSlots> v{};
    std::array<int64_t, ost_skew::kMaxSlots> dv{};
    std::array<int64_t, ost_skew::kMaxSlots> ev{};
    for (int s = 0; s < slots_; ++s) {
      v[s] = ost_skew::operand_output(out[s]);
      dv[s] = ost_skew::operand_d(d[s]);
      ev[s] = ost_skew::operand_e(e[s]);
    }
    auto v_at = [&](int s, int l) { return s >= l ? v[s - l] : int64_t{last_v_[s - l + slots_]}; };
    auto e_at = [&](int s, int l) { return s >= l ? ev[s - l] : int64_t{last_e_[s - l + slots_]}; };

    const int segment = static_cast<int>(words_ >> shift_);
    for (int s : {segment, segment + half}) {
      sens_[0] += v[s] * ev[s];
      sens_[1] += v_at(s, 1) * ev[s];
      sens_[2] += v[s] * e_at(s, 1);
      sens_[3] += v_at(s, 2) * ev[s];
      sens_[4] += v[s] * e_at(s, 2);
      sens_[5] += v_at(s, 1) * dv[s];
      sens_[6] += v_at(s, 2) * dv[s];
      sens_[7] += dv[s] * ev[s];
    }

    for (int s = 0; s < slots_; ++s) {
      last_v_[s] = static_cast<int32_t>(v[s]);
      last_e_[s] = static_cast<int32_t>(ev[s]);
    }
    ++words_;
  }

  int64_t sens(int kind) const { return sens_[kind]; }

 private:
  int slots_ = 16;
  int shift_ = 0;
  uint64_t words_ = 0;
  std::array<int64_t, ost_skew::kSensKinds> sens_{};
  std::array<int32_t, ost_skew::kMaxSlots> last_v_{};
  std::array<int32_t, ost_skew::kMaxSlots> last_e_{};
};

struct Bench {
  ost_skew::Config config;
  ost_skew::BlockAccumulator block;
  SegmentSens segment;
  uint16_t out[ost_skew::kMaxSlots] = {};
  int32_t d[ost_skew::kMaxSlots] = {};
  int32_t e[ost_skew::kMaxSlots] = {};
};

Bench bench;

}  // namespace

extern "C" {

void stats_model_slot(int slot, int sample, int d_term, int e_term) {
  bench.out[slot] = static_cast<uint16_t>(sample);
  bench.d[slot] = d_term;
  bench.e[slot] = e_term;
}

void stats_model_prime(int slots, int block_log2) {
  bench.config.slots = slots;
  bench.block.prime(bench.config, bench.out, bench.d, bench.e);
  bench.segment.prime(slots, block_log2, bench.out, bench.e);
}

void stats_model_add(int clip_flags) {
  bench.block.add(bench.out, bench.d, bench.e, clip_flags);
  bench.segment.add(bench.out, bench.d, bench.e);
}

int64_t stats_model_lag(int lag, int slot) { return bench.block.stats().lag[lag][slot]; }
int64_t stats_model_sum(int slot) { return bench.block.stats().sum[slot]; }
int64_t stats_model_parity(int slot) { return bench.block.stats().parity[slot]; }
int64_t stats_model_sens(int kind) { return bench.segment.sens(kind); }
int64_t stats_model_clip() { return bench.block.stats().clip; }
int64_t stats_model_words() { return bench.block.stats().words; }
}
