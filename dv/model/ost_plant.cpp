#include "ost_plant.h"

#include <algorithm>
#include <cmath>

namespace ost {

uint64_t Random::next() {
  state_ += 0x9E3779B97F4A7C15ull;
  uint64_t z = state_;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

double Random::uniform() { return static_cast<double>(next() >> 11) * 0x1.0p-53; }

uint32_t Random::below(uint32_t limit) {
  return static_cast<uint32_t>((next() >> 32) * limit >> 32);
}

double Random::gaussian() {
  if (spare_valid_) {
    spare_valid_ = false;
    return spare_;
  }
  double u1 = uniform();
  double u2 = uniform();
  if (u1 < 1e-300) u1 = 1e-300;
  const double radius = std::sqrt(-2.0 * std::log(u1));
  spare_ = radius * std::sin(2.0 * M_PI * u2);
  spare_valid_ = true;
  return radius * std::cos(2.0 * M_PI * u2);
}

Comb make_comb(double fundamental, int tones, double peak) {
  constexpr int kPoints = 1 << 18;
  Comb comb;
  comb.fundamental = fundamental;
  comb.period.assign(kPoints, 0.0);
  for (int m = 1; m <= tones; ++m) {
    const double phase = -M_PI * m * (m - 1) / tones;
    const int harmonic = 2 * m - 1;
    for (int i = 0; i < kPoints; ++i)
      comb.period[i] += std::cos(2.0 * M_PI * harmonic * i / kPoints + phase);
  }
  double largest = 0.0;
  for (double value : comb.period) largest = std::max(largest, std::fabs(value));
  for (double& value : comb.period) value *= peak / largest;
  return comb;
}

Plant::Plant() { reset(1); }

void Plant::configure(int lanes, int code_width) {
  lanes_ = std::clamp(lanes, 2, kLanes);
  codes_ = std::clamp(1 << code_width, 4, kCodes);
  for (int lane = 0; lane < kLanes; ++lane) set_ideal(lane);
}

void Plant::reset(uint64_t seed) {
  random_.seed(seed);
  for (int lane = 0; lane < kLanes; ++lane) set_ideal(lane);
  signal_ = Signal();
  noise_rms_ = 0.0;
  calibration_ = Signal();
  calibration_on_ = false;
  word_ = 0;
  code_.fill(0);
  overrange_.fill(false);
}

void Plant::finish_levels(int lane, const std::vector<double>& inl) {
  SubAdc& adc = adc_[lane];
  adc.level.assign(codes_, 0.0);
  adc.inl_peak = 0.0;
  // keep every code at least 0.3 LSB wide so that steps never swallow a code
  for (int k = 1; k < codes_; ++k) {
    double level = k - 0.5 + inl[k];
    if (k > 1) level = std::max(level, adc.level[k - 1] + 0.3);
    adc.level[k] = level;
    adc.inl_peak = std::max(adc.inl_peak, std::fabs(level - (k - 0.5)));
  }
}

void Plant::set_ideal(int lane) {
  adc_[lane].offset = 0.0;
  adc_[lane].gain = 1.0;
  finish_levels(lane, std::vector<double>(codes_, 0.0));
}

void Plant::set_random_inl(int lane, double peak_lsb, bool with_steps) {
  std::vector<double> inl(codes_, 0.0);
  const double bow = (2.0 * random_.uniform() - 1.0) * peak_lsb;
  const double second = (2.0 * random_.uniform() - 1.0) * peak_lsb * 0.3;
  std::array<int, 3> step_code{};
  std::array<double, 3> step_size{};
  const int steps = with_steps ? 3 : 0;
  for (int i = 0; i < steps; ++i) {
    step_code[i] = codes_ / 16 + static_cast<int>(random_.below(codes_ - codes_ / 8));
    step_size[i] = (2.0 * random_.uniform() - 1.0) * peak_lsb * 0.5;
  }
  for (int k = 1; k < codes_; ++k) {
    const double x = static_cast<double>(k) / codes_;
    double value = bow * std::sin(M_PI * x) + second * std::sin(2.0 * M_PI * x);
    for (int i = 0; i < steps; ++i)
      if (k >= step_code[i]) value += step_size[i];
    inl[k] = std::clamp(value, -peak_lsb, peak_lsb);
  }
  finish_levels(lane, inl);
}

// code never comes out: its upper level moves down onto its lower one
void Plant::set_missing_code(int lane, int code) {
  if (code < 1 || code >= codes_ - 1) return;
  SubAdc& adc = adc_[lane];
  const double low = adc.level[code];
  adc.level[code + 1] = low;
}

void Plant::convert(int lane, double value, int& code, bool& overrange) {
  const SubAdc& adc = adc_[lane];
  const double middle = (codes_ - 1) / 2.0;
  double x = (value - middle) * adc.gain + middle + adc.offset;
  if (noise_rms_ > 0.0) x += noise_rms_ * random_.gaussian();
  overrange = x < -0.5 || x > codes_ - 0.5;
  const auto first = adc.level.begin() + 1;
  code = static_cast<int>(std::upper_bound(first, adc.level.end(), x) - first);
}

double Plant::analog(int lane) {
  const double t = static_cast<double>(word_ * lanes_ + lane);
  if (calibration_on_)
    return calibration_.center + calibration_.amplitude *
                                     std::sin(2.0 * M_PI * calibration_.frequency * t +
                                              calibration_.phase);
  switch (signal_.kind) {
    case kSignalUniform:
      return signal_.low + (signal_.high - signal_.low) * random_.uniform();
    case kSignalMultiTone: {
      double sum = 0.0;
      for (int i = 0; i < signal_.tones; ++i)
        sum += std::sin(2.0 * M_PI * signal_.tone_frequency[i] * t + signal_.tone_phase[i]);
      return signal_.center + signal_.amplitude * sum / signal_.tones;
    }
    case kSignalSine:
      return signal_.center +
             signal_.amplitude * std::sin(2.0 * M_PI * signal_.frequency * t + signal_.phase);
    case kSignalComb: {
      double sum = signal_.center;
      for (const Comb& comb : signal_.combs) {
        const double cycles = comb.fundamental * t;
        const double position = (cycles - std::floor(cycles)) * comb.period.size();
        const size_t index = static_cast<size_t>(position) % comb.period.size();
        const size_t next = (index + 1) % comb.period.size();
        const double fraction = position - std::floor(position);
        sum += comb.period[index] + fraction * (comb.period[next] - comb.period[index]);
      }
      return sum;
    }
    default:
      return 0.0;
  }
}

void Plant::step() {
  for (int lane = 0; lane < lanes_; ++lane) {
    if (calibration_on_) {
      int code = 0;
      bool overrange = false;
      convert(lane, analog(lane), code, overrange);
      code_[lane] = code;
      overrange_[lane] = overrange;
    } else if (signal_.kind == kSignalConstant) {
      code_[lane] = signal_.constant;
      overrange_[lane] = false;
    } else if (signal_.kind == kSignalRawCodes) {
      code_[lane] = static_cast<int>(random_.below(codes_));
      overrange_[lane] = random_.uniform() < signal_.overrange_probability;
    } else {
      int code = 0;
      bool overrange = false;
      convert(lane, analog(lane), code, overrange);
      code_[lane] = code;
      overrange_[lane] = overrange;
    }
  }
  ++word_;
}

namespace {

// some denominator of the frequency's continued fraction lies between low and high
bool has_convergent_between(double frequency, double low, double high) {
  double previous = 0.0;
  double denominator = 1.0;
  double rest = frequency;
  for (int term = 0; term < 64 && rest > 0.0; ++term) {
    rest = 1.0 / rest;
    const double quotient = std::floor(rest);
    rest -= quotient;
    const double next = quotient * denominator + previous;
    previous = denominator;
    denominator = next;
    if (denominator >= low && denominator <= high) return true;
    if (denominator > high) return false;
  }
  return false;
}

}  // namespace

// The frequency is the fractional part of m times the golden ratio in cycles per word, so no lane
// sees the sine locked to its own sample rate. About one m in six puts the frequency so close to a
// fraction of small denominator that a 2^16-word record visits only a few hundred phases and leaves
// codes empty. Such an m is passed over for the next one that has a convergent between 2^13 and 2^16,
// which keeps the largest phase gap of a record of 2^16 words or more under 2^-12 of a cycle (about
// 3 LSB at mid-scale, which the noise fills).
void Plant::set_calibration_sine(double center, double amplitude, int golden_multiple,
                                 double phase) {
  const double golden = (1.0 + std::sqrt(5.0)) / 2.0;
  double per_word = 0.0;
  for (int multiple = golden_multiple;; ++multiple) {
    per_word = golden * multiple - std::floor(golden * multiple);
    if (has_convergent_between(per_word, 0x1.0p13, 0x1.0p16)) break;
  }
  calibration_ = Signal();
  calibration_.kind = kSignalSine;
  calibration_.center = center;
  calibration_.amplitude = amplitude;
  calibration_.frequency = per_word / kLanes;
  calibration_.phase = phase;
}

void Plant::set_calibration_tone(double center, double amplitude, double per_word,
                                 double phase) {
  calibration_ = Signal();
  calibration_.kind = kSignalSine;
  calibration_.center = center;
  calibration_.amplitude = amplitude;
  calibration_.frequency = per_word / kLanes;
  calibration_.phase = phase;
}

double Plant::input_level(int lane, int k) const {
  const SubAdc& adc = adc_[lane];
  return (adc.level[k] - adc.offset - 2047.5) / adc.gain + 2047.5;
}

}  // namespace ost
