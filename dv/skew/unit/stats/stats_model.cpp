// reference side of the statistics bench: the block accumulator of the model, one word at a time
#include <array>
#include <cstdint>

#include "../../model/ost_skew_arith.h"

namespace {

struct Bench {
  ost_skew::Config config;
  ost_skew::BlockAccumulator block;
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
  bench.block.prime(bench.config, block_log2, bench.out, bench.d, bench.e);
}

void stats_model_add(int clip_flags) {
  bench.block.add(bench.out, bench.d, bench.e, clip_flags);
}

int64_t stats_model_lag(int lag, int slot) { return bench.block.stats().lag[lag][slot]; }
int64_t stats_model_sum(int slot) { return bench.block.stats().sum[slot]; }
int64_t stats_model_parity(int slot) { return bench.block.stats().parity[slot]; }
int64_t stats_model_sens(int kind) { return bench.block.stats().sens[kind]; }
int64_t stats_model_clip() { return bench.block.stats().clip; }
int64_t stats_model_words() { return bench.block.stats().words; }
}
