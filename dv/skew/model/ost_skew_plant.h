#pragma once

#include <complex>
#include <cstdint>
#include <vector>

namespace ost_skew {

constexpr double kSampleRateGhz = 9.2;
constexpr double kNominalBandwidthGhz = 12.0;
constexpr double kSamplePeriodPs = 1000.0 / kSampleRateGhz;
constexpr int kCodes = 4096;
// width of the raised-cosine edges of the band noise power spectrum, in cycles a sample
constexpr double kNoiseEdge = 0.02;

// splitmix64, so every run is reproducible across compilers and libraries
class Random {
 public:
  explicit Random(uint64_t seed = 1) : state_(seed) {}
  uint64_t next();
  double uniform();  // [0, 1)
  double gaussian();

 private:
  uint64_t state_;
};

struct Lane {
  double skew_ps = 0.0;  // positive samples late
  double bandwidth_ghz = kNominalBandwidthGhz;
  double gain = 1.0;
};

// frequency in cycles a sample at the aggregate rate, amplitude in LSB
struct Tone {
  double frequency = 0.0;
  double amplitude = 0.0;
  double phase = 0.0;
};

// Equal tones, one drawn in each equal part of [low, high], with random phases. No tone lies near
// a multiple of fs/32 and no two tones have a sum or difference near a multiple of fs/16, because
// such pairs leave a fixed slot pattern in the lag products.
std::vector<Tone> make_multitone(double low, double high, double rms_lsb, int count,
                                 Random& random);

// Band-limited noise stand-in: many equal tones at random frequencies and phases in [low, high],
// with no guard, so pairs near multiples of fs/16 occur as they do in noise.
std::vector<Tone> make_noise(double low, double high, double rms_lsb, int count, Random& random);

// amplitude in LSB of a sine at the given level, 0 dBFS being a full-scale sine
double dbfs_amplitude(double dbfs);

class Plant {
 public:
  explicit Plant(int slots = 16);
  void seed(uint64_t seed);
  void set_lane(int slot, const Lane& lane);
  const Lane& lane(int slot) const { return lanes_[slot]; }
  void set_noise(double rms_lsb) { noise_rms_ = rms_lsb; }
  void set_tones(const std::vector<Tone>& tones);
  // Band-limited Gaussian noise, alone or under the tones. Its power spectrum is flat from low to
  // high with raised-cosine edges centred on them, and rms_lsb is the rms ahead of the lanes'
  // responses. An rms of 0 turns it off.
  void set_band_noise(double low, double high, double rms_lsb);
  void set_offset(double lsb) { offset_ = lsb; }
  // codes 0 and 4095 leave as code centres with an overrange flag, as the INL engine sends them
  void set_inl_format(bool on) { inl_format_ = on; }
  void restart(uint64_t word = 0);

  // next word, unsigned 12.4; bit s of overrange is set for an overrange code in slot s
  void word(uint16_t* out, int* overrange);

 private:
  void prepare();
  void prepare_band();
  void refill_white();

  int slots_;
  std::vector<Lane> lanes_;
  std::vector<Tone> tones_;
  double noise_rms_ = 0.0;
  double offset_ = 0.0;
  bool inl_format_ = false;
  Random random_;
  std::vector<float> gauss_table_;
  uint64_t word_ = 0;
  // per slot and tone, the tone's complex amplitude at the slot's instant of word 0
  std::vector<float> coef_re_;
  std::vector<float> coef_im_;
  std::vector<double> phasor_re_;
  std::vector<double> phasor_im_;
  std::vector<double> rotation_re_;
  std::vector<double> rotation_im_;
  bool prepared_ = false;

  // band noise: one white sequence at the aggregate rate through a FIR a lane, which holds the
  // band, the lane's response, gain and instant
  double band_low_ = 0.0;
  double band_high_ = 0.0;
  double band_rms_ = 0.0;
  double gauss_rms_ = 1.0;
  Random band_random_;
  std::vector<float> band_taps_;
  std::vector<float> white_;
  size_t white_next_ = 0;
  bool band_prepared_ = false;
};

}  // namespace ost_skew
