#include <cstdint>

#include "../../model/ost_skew_arith.h"

namespace {

constexpr int kSlotsMax = ost_skew::kMaxSlots;

void to_samples(const int* words, uint16_t* samples, int slots) {
  for (int s = 0; s < slots; ++s) samples[s] = static_cast<uint16_t>(words[s]);
}

}  // namespace

extern "C" void ost_skew_fir_ref_word(int slots, int half_taps, const int* previous,
                                      const int* current, const int* next, int previous_valid,
                                      int next_valid, const int* gain, const int* delay,
                                      const int* bw, int bypass, int* out, int* d_term,
                                      int* e_term) {
  ost_skew::Config config;
  config.slots = slots;
  config.half_taps = half_taps;

  uint16_t previous_word[kSlotsMax];
  uint16_t current_word[kSlotsMax];
  uint16_t next_word[kSlotsMax];
  to_samples(previous, previous_word, slots);
  to_samples(current, current_word, slots);
  to_samples(next, next_word, slots);

  ost_skew::ParamSet params(slots);
  for (int s = 0; s < slots; ++s) {
    params.gain[s] = static_cast<int16_t>(gain[s]);
    params.delay[s] = static_cast<int16_t>(delay[s]);
    params.bw[s] = static_cast<int16_t>(bw[s]);
  }

  uint16_t corrected[kSlotsMax];
  int32_t d_values[kSlotsMax];
  int32_t e_values[kSlotsMax];
  ost_skew::correct_word(config, previous_word, current_word, next_word, previous_valid != 0,
                         next_valid != 0, params, bypass != 0, corrected, d_values, e_values);

  for (int s = 0; s < slots; ++s) {
    out[s] = corrected[s];
    d_term[s] = d_values[s];
    e_term[s] = e_values[s];
  }
}
