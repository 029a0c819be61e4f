#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace ost {

// production sizes, the capacity of every array. A smaller build (Plant::configure) uses the first
// lanes and codes.
constexpr int kLanes = 16;
constexpr int kCodes = 4096;
constexpr int kMaxCode = kCodes - 1;

// splitmix64 keeps every run reproducible across compilers and libraries
class Random {
 public:
  explicit Random(uint64_t seed = 1) : state_(seed) {}
  void seed(uint64_t seed) { state_ = seed; }
  uint64_t next();
  double uniform();  // [0, 1)
  double gaussian();
  uint32_t below(uint32_t limit);

 private:
  uint64_t state_;
  bool spare_valid_ = false;
  double spare_ = 0.0;
};

struct SubAdc {
  double offset = 0.0;
  double gain = 1.0;
  // level[k] is the lower transition of code k, level[0] unused
  std::vector<double> level;
  double inl_peak = 0.0;
};

enum SignalKind {
  kSignalUniform = 0,
  kSignalMultiTone = 1,
  kSignalConstant = 2,
  kSignalSine = 3,
  kSignalRawCodes = 4,
  kSignalComb = 5,
};

// the first n odd harmonics of a fundamental, one period tabulated
struct Comb {
  double fundamental = 0.0;  // cycles per sample
  std::vector<double> period;
};

// Schroeder phases keep the crest factor low, and odd harmonics alone make the amplitude
// distribution symmetric, so the codes from center - peak to center + peak are covered evenly
Comb make_comb(double fundamental, int tones, double peak);


struct Signal {
  SignalKind kind = kSignalUniform;
  double low = 0.0;
  double high = 4095.0;
  double amplitude = 0.0;
  double center = 2047.5;
  double frequency = 0.0;  // cycles per sample at the interleaved rate
  double phase = 0.0;
  int tones = 1;
  std::array<double, 8> tone_frequency{};
  std::array<double, 8> tone_phase{};
  int constant = 0;
  double overrange_probability = 0.0;
  std::vector<Comb> combs;
};

class Plant {
 public:
  Plant();
  void configure(int lanes, int code_width);
  void reset(uint64_t seed);

  void set_ideal(int lane);
  void set_random_inl(int lane, double peak_lsb, bool with_steps);
  void set_missing_code(int lane, int code);
  void set_offset(int lane, double lsb) { adc_[lane].offset = lsb; }
  void set_gain(int lane, double gain) { adc_[lane].gain = gain; }
  void set_noise(double rms_lsb) { noise_rms_ = rms_lsb; }
  void set_signal(const Signal& signal) { signal_ = signal; }
  Signal& signal() { return signal_; }
  const SubAdc& adc(int lane) const { return adc_[lane]; }

  // quantize one analog value through one sub-ADC
  void convert(int lane, double value, int& code, bool& overrange);

  // next word, one sample per sub-ADC at time 16w + slot
  void step();
  int code(int lane) const { return code_[lane]; }
  int overrange(int lane) const { return overrange_[lane] ? 1 : 0; }

  // calibration sine and the front end's switch between it and the user signal
  void set_calibration_sine(double center, double amplitude, int golden_multiple, double phase);
  void set_calibration_tone(double center, double amplitude, double per_word, double phase);
  void select_calibration(bool on) { calibration_on_ = on; }
  bool calibration_selected() const { return calibration_on_; }
  double calibration_frequency() const { return calibration_.frequency; }

  // lower transition of code k of one sub-ADC at the plant's input, gain and offset included
  double input_level(int lane, int k) const;

 private:
  double analog(int lane);
  void finish_levels(int lane, const std::vector<double>& inl);

  Random random_;
  int lanes_ = kLanes;
  int codes_ = kCodes;
  std::array<SubAdc, kLanes> adc_;
  Signal signal_;
  double noise_rms_ = 0.0;
  uint64_t word_ = 0;
  std::array<int, kLanes> code_{};
  std::array<bool, kLanes> overrange_{};
  Signal calibration_;
  bool calibration_on_ = false;
};

}  // namespace ost
