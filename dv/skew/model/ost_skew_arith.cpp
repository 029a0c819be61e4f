#include "ost_skew_arith.h"

#include <algorithm>
#include <cstdlib>

#include "ost_skew_coef.h"

namespace ost_skew {

namespace {

int64_t round_shift(int64_t value, int shift) {
  if (shift == 0) return value;
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  return std::min(std::max(value, low), high);
}

}  // namespace

void correct_word(const Config& config, const uint16_t* prev, const uint16_t* cur,
                  const uint16_t* next, bool prev_contiguous, bool next_contiguous,
                  const ParamSet& params, bool bypass, uint16_t* out, int32_t* d_term,
                  int32_t* e_term) {
  const int slots = config.slots;
  const int half = config.half_taps;
  const bool have_prev = prev != nullptr && prev_contiguous;
  const bool have_next = next != nullptr && next_contiguous;

  if (bypass) {
    for (int s = 0; s < slots; ++s) {
      out[s] = cur[s];
      d_term[s] = 0;
      e_term[s] = 0;
    }
    return;
  }

  // centred window from slot -K to slot SLOTS-1+K, zero where a neighbour is missing
  std::array<int16_t, kMaxSlots + 2 * ost_skew_coef::kHalfTaps> window{};
  // slots beyond SLOTS read zeros and are not used
  for (int i = 0; i < half; ++i) {
    window[i] = have_prev ? static_cast<int16_t>(prev[slots - half + i] - kMidScale) : 0;
    window[half + slots + i] = have_next ? static_cast<int16_t>(next[i] - kMidScale) : 0;
  }
  for (int i = 0; i < slots; ++i) window[half + i] = static_cast<int16_t>(cur[i] - kMidScale);
  const int* d_coef = ost_skew_coef::kD + ost_skew_coef::kHalfTaps;
  const int* e_coef = ost_skew_coef::kE + ost_skew_coef::kHalfTaps;

  // Filter sums for every slot, tap by tap. They fit 32 bits, because the absolute coefficients
  // of either filter sum to less than 4.
  std::array<int32_t, kMaxSlots> d_sum{};
  std::array<int32_t, kMaxSlots> e_sum{};
  for (int k = -half; k <= half; ++k) {
    const int32_t d_tap = d_coef[k];
    const int32_t e_tap = e_coef[k];
    const int16_t* source = &window[half - k];
    for (int s = 0; s < kMaxSlots; ++s) {
      d_sum[s] += d_tap * source[s];
      e_sum[s] += e_tap * source[s];
    }
  }

  for (int s = 0; s < slots; ++s) {
    // gap rule
    const bool used = (s >= half || have_prev) && (s < slots - half || have_next);
    const int64_t d = used ? round_shift(d_sum[s], ost_skew_coef::kCoefFrac) : 0;
    const int64_t e = used ? round_shift(e_sum[s], ost_skew_coef::kCoefFrac) : 0;
    const int64_t x = window[s + half];
    const int64_t term = params.gain[s] * x + 4 * params.delay[s] * d + 8 * params.bw[s] * e;
    const int64_t y = x + round_shift(term, 20) + kMidScale;
    out[s] = static_cast<uint16_t>(clamp64(y, 0, 65535));
    d_term[s] = static_cast<int32_t>(d);
    e_term[s] = static_cast<int32_t>(e);
  }
}

int32_t operand_output(uint16_t y) {
  return static_cast<int32_t>(clamp64((static_cast<int64_t>(y) - kMidScale + 8) >> 4, -2048, 2047));
}

int32_t operand_d(int32_t d) {
  return static_cast<int32_t>(clamp64((static_cast<int64_t>(d) + 8) >> 4, -8191, 8191));
}

int32_t operand_e(int32_t e) {
  return static_cast<int32_t>(clamp64((static_cast<int64_t>(e) + 2) >> 2, -8191, 8191));
}

void BlockAccumulator::prime(const Config& config, int block_log2, const uint16_t* out,
                             const int32_t* d, const int32_t* e) {
  (void)d;
  config_ = config;
  int pair_log2 = 0;
  while ((2 << pair_log2) < config_.slots) ++pair_log2;
  segment_log2_ = block_log2 - pair_log2;
  stats_ = BlockStats{};
  for (int s = 0; s < config_.slots; ++s) {
    last_v_[s] = operand_output(out[s]);
    last_e_[s] = operand_e(e[s]);
  }
}

void BlockAccumulator::add(const uint16_t* out, const int32_t* d, const int32_t* e,
                           int clip_flags) {
  const int slots = config_.slots;
  const int half_slots = slots / 2;
  const uint32_t j = stats_.words;
  std::array<int32_t, kMaxSlots> v{};
  std::array<int32_t, kMaxSlots> dv{};
  std::array<int32_t, kMaxSlots> ev{};
  for (int s = 0; s < slots; ++s) {
    v[s] = operand_output(out[s]);
    dv[s] = operand_d(d[s]);
    ev[s] = operand_e(e[s]);
  }

  // operands at n - l, reaching into the word before
  auto v_at = [&](int s, int l) { return s >= l ? v[s - l] : last_v_[s - l + slots]; };
  auto e_at = [&](int s, int l) { return s >= l ? ev[s - l] : last_e_[s - l + slots]; };

  for (int s = 0; s < slots; ++s) {
    for (int l = 0; l < kLags; ++l) stats_.lag[l][s] += int64_t{v[s]} * v_at(s, l);
    stats_.sum[s] += v[s];
    stats_.parity[s] += (j & 1) ? -v[s] : v[s];
    if (clip_flags >> s & 1) ++stats_.clip;
  }

  // sensitivity products on two slots, stepping once a segment of N / (SLOTS/2) words
  const int first = static_cast<int>(j >> segment_log2_);
  for (int s : {first, first + half_slots}) {
    stats_.sens[0] += int64_t{v[s]} * ev[s];
    stats_.sens[1] += int64_t{v_at(s, 1)} * ev[s];
    stats_.sens[2] += int64_t{v[s]} * e_at(s, 1);
    stats_.sens[3] += int64_t{v_at(s, 2)} * ev[s];
    stats_.sens[4] += int64_t{v[s]} * e_at(s, 2);
    stats_.sens[5] += int64_t{v_at(s, 1)} * dv[s];
    stats_.sens[6] += int64_t{v_at(s, 2)} * dv[s];
    stats_.sens[7] += int64_t{dv[s]} * ev[s];
  }

  for (int s = 0; s < slots; ++s) {
    last_v_[s] = v[s];
    last_e_[s] = ev[s];
  }
  ++stats_.words;
}

namespace {

using int128 = __int128;

constexpr int kUnit = 24;
constexpr int kTwiddleFrac = 14;
constexpr int kGroupFrac = 16;
constexpr int64_t kDelayHold = int64_t{1} << (kUnit - 6);
constexpr int64_t kHighBand = -(int64_t{7} << (kUnit - 3));
constexpr int kStepShift[kKinds] = {kUnit - kGainFrac, kUnit - kDelayFrac, kUnit - kBwFrac};
constexpr int32_t kCos[16] = {16384,  15137,  11585,  6270,  0,     -6270, -11585, -15137,
                              -16384, -15137, -11585, -6270, 0,     6270,  11585,  15137};

int32_t cosine(int index) { return kCos[index & 15]; }
int32_t sine(int index) { return kCos[(index + 12) & 15]; }

int bit_length(uint64_t value) {
  int length = 0;
  while (value != 0) {
    ++length;
    value >>= 1;
  }
  return length;
}

int128 round128(int128 value, int shift) {
  if (shift <= 0) return value << -shift;
  return (value + (int128{1} << (shift - 1))) >> shift;
}

int64_t clamp32(int128 value) {
  const int128 limit = (int128{1} << 31) - 1;
  return static_cast<int64_t>(value > limit ? limit : (value < -limit ? -limit : value));
}

}  // namespace

// The pipelined divider: both operands shifted right until the divisor fits 32 bits, then
// floor(a 2^24 / b), saturated below 2 when a is not below 2 b. 0 for a zero divisor.
int64_t ratio(int64_t dividend, int64_t divisor) {
  if (divisor <= 0) return 0;
  const int shift = std::max(0, bit_length(static_cast<uint64_t>(divisor)) - 32);
  const int64_t a = dividend >> shift;
  const int64_t b = divisor >> shift;
  if (a >= 2 * b) return (int64_t{1} << (kUnit + 1)) - 1;
  return static_cast<int64_t>((static_cast<int128>(a) << kUnit) / b);
}

int64_t signed_ratio(int64_t dividend, int64_t divisor) {
  return dividend < 0 ? -ratio(-dividend, divisor) : ratio(dividend, divisor);
}

namespace {

// the parameter ranges, relative
constexpr int64_t kResidualLimitGain = int64_t{1} << 19;
constexpr int64_t kResidualLimitDelay = int64_t{1} << 21;
// the lag-0 slot error that gain and bandwidth within their ranges stay below
constexpr int64_t kResidualLimitPower = int64_t{1} << 21;

int64_t product(int64_t a, int64_t b) {
  return static_cast<int64_t>(round128(static_cast<int128>(a) * b, kUnit));
}

}  // namespace

UpdateResult update(const Config& config, const BlockStats& stats, int block_log2,
                    const ParamSet& live, const UpdateSettings& settings, UpdateState& state) {
  const int slots = config.slots;
  const int slot_bits = bit_length(static_cast<uint64_t>(slots)) - 1;
  const int twiddle_step = 16 / slots;
  const int length_log2 = block_log2;
  auto previous = [slots](int s, int l) { return (s - l + slots) % slots; };

  UpdateResult result;
  result.next = live;
  UpdateTrace& trace = result.trace;

  // clipping
  const uint64_t words = uint64_t{1} << length_log2;
  if ((static_cast<uint64_t>(stats.clip) << 12) > uint64_t{settings.lim_clip} * words) {
    result.code = Code::Clipping;
    return result;
  }

  // activity about the grand mean
  int64_t power = 0;
  int64_t total = 0;
  for (int s = 0; s < slots; ++s) {
    power += stats.lag[0][s];
    total += stats.sum[s];
  }
  const int64_t grand = static_cast<int64_t>(round128(total, length_log2));
  trace.activity = power - ((grand * grand) << (length_log2 - slot_bits));
  const int64_t mean_power = power >> slot_bits;
  trace.mean_power = mean_power;
  trace.grand_mean = grand;
  if (mean_power == 0 ||
      trace.activity < (static_cast<int64_t>(settings.lim_activity) << (length_log2 + slot_bits))) {
    result.code = Code::LowActivity;
    return result;
  }

  // locked content, a chi-square test of the slot means against the power
  auto spread = [&](const std::array<int64_t, kMaxSlots>& sums) {
    std::array<int64_t, kMaxSlots> means{};
    int64_t sum = 0;
    for (int s = 0; s < slots; ++s) {
      means[s] = static_cast<int64_t>(round128(sums[s], length_log2 - 8));
      sum += means[s];
    }
    const int64_t average = sum >> slot_bits;
    int64_t square = 0;
    for (int s = 0; s < slots; ++s) square += (means[s] - average) * (means[s] - average);
    return square;
  };
  trace.spread_sum = spread(stats.sum);
  trace.spread_parity = spread(stats.parity);
  const int128 lock_bound = static_cast<int128>(settings.lim_locked) * (trace.activity >> length_log2);
  trace.lock_bound = static_cast<int64_t>(lock_bound);
  const int lock_shift = length_log2 + slot_bits - 12;
  if ((static_cast<int128>(trace.spread_sum) << lock_shift) > lock_bound ||
      (static_cast<int128>(trace.spread_parity) << lock_shift) > lock_bound) {
    result.code = Code::Locked;
    return result;
  }

  // slot errors, lag 0 against the average, lags 1 and 2 against the two slots' own powers
  std::array<std::array<int64_t, kMaxSlots>, kLags> error{};
  std::array<int64_t, kLags> error_mean{};
  for (int s = 0; s < slots; ++s) {
    error[0][s] = ratio(stats.lag[0][s], mean_power) - (int64_t{1} << kUnit);
    for (int l = 1; l < kLags; ++l) {
      const int64_t own = (stats.lag[0][s] + stats.lag[0][previous(s, l)]) >> 1;
      error[l][s] = signed_ratio(stats.lag[l][s], own);
    }
  }
  for (int l = 0; l < kLags; ++l) {
    int64_t sum = 0;
    for (int s = 0; s < slots; ++s) sum += error[l][s];
    error_mean[l] = sum >> slot_bits;
    trace.error_mean[l] = error_mean[l];
    for (int s = 0; s < slots; ++s) {
      error[l][s] -= error_mean[l];
      trace.error[l][s] = error[l][s];
    }
  }

  // sensitivities, relative to the mean lag-0 power
  const int64_t a = signed_ratio(stats.sens[0], 8 * mean_power);
  const int64_t c1 = signed_ratio(stats.sens[1], 8 * mean_power);
  const int64_t c1p = signed_ratio(stats.sens[2], 8 * mean_power);
  const int64_t c2 = signed_ratio(stats.sens[3], 8 * mean_power);
  const int64_t c2p = signed_ratio(stats.sens[4], 8 * mean_power);
  const int64_t k1 = signed_ratio(stats.sens[5], 2 * mean_power);
  const int64_t k2 = 2 * signed_ratio(stats.sens[6], 4 * mean_power);
  const int64_t b1 = c1 - product(error_mean[1], a);
  const int64_t b1p = c1p - product(error_mean[1], a);
  const int64_t b2 = c2 - product(error_mean[2], a);
  const int64_t b2p = c2p - product(error_mean[2], a);
  // The filters are fitted up to 0.42 fs, so an input whose lag-1 correlation is below -7/8 (a tone
  // above about 0.42 fs) would pull the delay to what suits that tone alone.
  const bool delay_hold = std::llabs(k1) < kDelayHold || error_mean[1] < kHighBand;
  int64_t kappa = 0;
  if (!delay_hold) {
    kappa = 2 * ratio(std::llabs(k2), 2 * std::llabs(k1));
    if ((k1 < 0) != (k2 < 0)) kappa = -kappa;
  }
  const int64_t phi0 = b2 - product(kappa, b1);
  const int64_t phi1 = -product(kappa, b1 + b1p);
  const int64_t phi2 = b2p - product(kappa, b1p);
  trace.a = a;
  trace.c1 = c1;
  trace.c1p = c1p;
  trace.c2 = c2;
  trace.c2p = c2p;
  trace.k1 = k1;
  trace.k2 = k2;
  trace.b1 = b1;
  trace.b1p = b1p;
  trace.b2 = b2;
  trace.b2p = b2p;
  trace.kappa = kappa;
  trace.phi = {phi0, phi1, phi2};
  trace.delay_hold = delay_hold;

  // bandwidth pattern response, one term a slot-frequency pattern
  const int patterns = slots / 2;
  std::array<int64_t, kMaxSlots / 2 + 1> response_re{};
  std::array<int64_t, kMaxSlots / 2 + 1> response_im{};
  std::array<int64_t, kMaxSlots / 2 + 1> response_power{};
  bool narrow = delay_hold;
  const int128 narrow_bound = static_cast<int128>(settings.lim_narrow) * settings.lim_narrow << 16;
  for (int nu = 1; nu <= patterns; ++nu) {
    const int t1 = nu * twiddle_step;
    const int t2 = 2 * nu * twiddle_step;
    response_re[nu] = clamp32(
        phi0 + round128(static_cast<int128>(phi1) * cosine(t1) + static_cast<int128>(phi2) * cosine(t2),
                        kTwiddleFrac));
    response_im[nu] = clamp32(-round128(
        static_cast<int128>(phi1) * sine(t1) + static_cast<int128>(phi2) * sine(t2), kTwiddleFrac));
    response_power[nu] = response_re[nu] * response_re[nu] + response_im[nu] * response_im[nu];
    if (response_power[nu] == 0 || response_power[nu] < narrow_bound) narrow = true;
  }
  trace.narrow = narrow;
  trace.response_re = response_re;
  trace.response_im = response_im;
  trace.response_power = response_power;

  // bandwidth residual, inverted pattern by pattern
  std::array<int64_t, kMaxSlots> bandwidth{};
  if (!narrow) {
    std::array<int64_t, kMaxSlots> free_of_delay{};
    for (int s = 0; s < slots; ++s)
      free_of_delay[s] =
          clamp32(error[2][s] - product(kappa, error[1][s] + error[1][previous(s, 1)]));
    std::array<int64_t, kMaxSlots / 2 + 1> estimate_re{};
    std::array<int64_t, kMaxSlots / 2 + 1> estimate_im{};
    for (int nu = 1; nu <= patterns; ++nu) {
      int128 sum_re = 0;
      int128 sum_im = 0;
      for (int s = 0; s < slots; ++s) {
        const int t = nu * s * twiddle_step;
        sum_re += static_cast<int128>(free_of_delay[s]) * cosine(t);
        sum_im -= static_cast<int128>(free_of_delay[s]) * sine(t);
      }
      const int64_t f_re = clamp32(round128(sum_re, kTwiddleFrac));
      const int64_t f_im = clamp32(round128(sum_im, kTwiddleFrac));
      trace.f_re[nu] = f_re;
      trace.f_im[nu] = f_im;

      // reciprocal of the regularized response through the divider, normalized to 32 bits
      const uint64_t response = static_cast<uint64_t>(response_power[nu]) +
                                (static_cast<uint64_t>(settings.lim_regular) * settings.lim_regular << 16);
      trace.regularized[nu] = static_cast<int64_t>(response);
      const int length = bit_length(response);
      const int64_t normal =
          static_cast<int64_t>(length > 32 ? response >> (length - 32) : response << (32 - length));
      const int64_t reciprocal = ratio(int64_t{1} << 31, normal);
      const int shift = length - (kGroupFrac + 1);
      const int64_t inverse_re =
          clamp32(round128(static_cast<int128>(response_re[nu]) * reciprocal, shift));
      const int64_t inverse_im =
          clamp32(round128(-static_cast<int128>(response_im[nu]) * reciprocal, shift));
      estimate_re[nu] = clamp32(round128(
          static_cast<int128>(f_re) * inverse_re - static_cast<int128>(f_im) * inverse_im, kGroupFrac));
      estimate_im[nu] = clamp32(round128(
          static_cast<int128>(f_re) * inverse_im + static_cast<int128>(f_im) * inverse_re, kGroupFrac));
      trace.reciprocal[nu] = reciprocal;
      trace.inverse_re[nu] = inverse_re;
      trace.inverse_im[nu] = inverse_im;
    }
    estimate_im[patterns] = 0;
    trace.estimate_re = estimate_re;
    trace.estimate_im = estimate_im;
    trace.free_of_delay = free_of_delay;
    for (int s = 0; s < slots; ++s) {
      int128 sum = 0;
      for (int nu = 1; nu <= patterns; ++nu) {
        const int t = nu * s * twiddle_step;
        const int weight = nu == patterns ? 1 : 2;
        sum += weight * (static_cast<int128>(estimate_re[nu]) * cosine(t) -
                         static_cast<int128>(estimate_im[nu]) * sine(t));
      }
      bandwidth[s] = clamp32(round128(sum, kTwiddleFrac + slot_bits));
    }
  }

  // delay residual, spacing errors integrated along the slots
  std::array<int64_t, kMaxSlots> delay{};
  if (!delay_hold) {
    std::array<int64_t, kMaxSlots> spacing{};
    int64_t spacing_sum = 0;
    for (int s = 0; s < slots; ++s) {
      const int64_t rest =
          error[1][s] - static_cast<int64_t>(round128(
                            static_cast<int128>(b1) * bandwidth[s] +
                                static_cast<int128>(b1p) * bandwidth[previous(s, 1)],
                            kUnit));
      int64_t value = ratio(std::llabs(rest), std::llabs(k1));
      if ((rest < 0) != (k1 < 0)) value = -value;
      spacing[s] = value;
      spacing_sum += value;
    }
    trace.spacing = spacing;
    int64_t position = 0;
    int64_t position_sum = 0;
    for (int s = 0; s < slots; ++s) {
      position += spacing[s] - (spacing_sum >> slot_bits);
      delay[s] = position;
      position_sum += position;
    }
    for (int s = 0; s < slots; ++s) delay[s] -= position_sum >> slot_bits;
  }

  // gain residual
  std::array<int64_t, kMaxSlots> gain{};
  if (!narrow)
    for (int s = 0; s < slots; ++s) gain[s] = (error[0][s] >> 1) - product(a, bandwidth[s]);

  // residuals beyond the parameter ranges come from second-order locked content
  for (int s = 0; s < slots; ++s) {
    if (std::llabs(delay[s]) > kResidualLimitDelay || std::llabs(gain[s]) > kResidualLimitGain ||
        std::llabs(error[0][s]) > kResidualLimitPower) {
      result.code = Code::Locked;
      return result;
    }
  }

  // loop gain, zero mean, clamp
  result.code = narrow ? Code::Narrowband : Code::Updated;
  trace.mu = state.used_blocks < settings.acq_blocks ? settings.mu_acq : settings.mu_track;
  trace.mu_bw = settings.mu_bw;
  const std::array<int64_t, kKinds> clamp_limit = {
      std::min<int64_t>(settings.clamp_gain, kParamMax),
      std::min<int64_t>(settings.clamp_delay, kParamMax),
      std::min<int64_t>(settings.clamp_bw, kParamMax)};
  const std::array<const std::array<int64_t, kMaxSlots>*, kKinds> residual = {&gain, &delay,
                                                                               &bandwidth};
  int64_t largest = 0;
  for (int k = 0; k < kKinds; ++k) {
    int64_t sum = 0;
    for (int s = 0; s < slots; ++s) {
      const int64_t raw = clamp32(-static_cast<int128>((*residual[k])[s]));
      trace.residual[k][s] = (*residual[k])[s];
      const uint32_t mu = k == 2 ? trace.mu_bw : trace.mu;
      const int64_t step =
          static_cast<int64_t>(round128(static_cast<int128>(raw) * mu, 8 + kStepShift[k]));
      trace.step[k][s] = step;
      sum += step;
    }
    trace.step_mean[k] = static_cast<int64_t>(round128(sum, slot_bits));
    for (int s = 0; s < slots; ++s) {
      const int64_t centred = trace.step[k][s] - trace.step_mean[k];
      trace.centred_step[k][s] = centred;
      largest = std::max<int64_t>(largest, std::llabs(centred));
      const int64_t wanted = live.kind(k)[s] + centred;
      const int64_t kept = clamp64(wanted, -clamp_limit[k], clamp_limit[k]);
      if (kept != wanted) result.clamped_now = true;
      result.next.kind(k)[s] = static_cast<int16_t>(kept);
    }
  }
  trace.largest_step = largest;

  // schedule and convergence
  if (state.used_blocks != UINT32_MAX) ++state.used_blocks;
  if (result.clamped_now) state.clamped = true;
  if (largest <= static_cast<int64_t>(settings.lim_converged)) {
    if (state.converged_run != UINT32_MAX) ++state.converged_run;
    if (!state.converged && state.converged_run >= settings.conv_blocks) {
      state.converged = true;
      result.converged_rise = true;
    }
  } else {
    state.converged_run = 0;
    state.converged = false;
  }
  return result;
}

}  // namespace ost_skew
