#include "ost_skew_plant.h"

#include <algorithm>
#include <array>
#include <cmath>

namespace ost_skew {

namespace {

// a small table stays in the first-level cache, and tails beyond 3.5 sigma do not matter here
constexpr int kGaussBits = 12;
constexpr int kGaussPerDraw = 5;
constexpr int kPhaseRefresh = 4096;

// Band noise filter of 2 kNoiseHalf + 1 taps, designed on a grid of kNoiseGrid frequencies. Each
// dot product keeps kNoisePartials interleaved sums over taps padded with zeros to kNoiseLength,
// so that the compiler vectorizes it without -ffast-math.
constexpr int kNoiseHalf = 80;
constexpr int kNoiseTaps = 2 * kNoiseHalf + 1;
constexpr int kNoiseGrid = 8192;
constexpr int kNoisePartials = 8;
constexpr int kNoiseLength = (kNoiseTaps + kNoisePartials - 1) / kNoisePartials * kNoisePartials;
constexpr size_t kWhiteBlock = 1 << 16;

double inverse_normal(double p) {
  double low = -10.0;
  double high = 10.0;
  for (int i = 0; i < 80; ++i) {
    const double middle = 0.5 * (low + high);
    if (0.5 * std::erfc(-middle / std::sqrt(2.0)) < p)
      low = middle;
    else
      high = middle;
  }
  return 0.5 * (low + high);
}

// square root of the power spectrum, raised-cosine edges centred on low and high
double band_amplitude(double f, double low, double high) {
  if (f <= low - kNoiseEdge / 2 || f >= high + kNoiseEdge / 2) return 0.0;
  double power = 1.0;
  if (f < low + kNoiseEdge / 2)
    power *= 0.5 - 0.5 * std::cos(M_PI * (f - low + kNoiseEdge / 2) / kNoiseEdge);
  if (f > high - kNoiseEdge / 2)
    power *= 0.5 + 0.5 * std::cos(M_PI * (f - high + kNoiseEdge / 2) / kNoiseEdge);
  return std::sqrt(power);
}

// Impulse response of the band through a one-pole lane at offsets -kNoiseHalf to kNoiseHalf from
// the lane's instant, Blackman-windowed, for white draws of unit variance. A bandwidth of 0 leaves
// the band alone.
std::vector<double> band_kernel(const std::vector<double>& frequency,
                                const std::vector<double>& amplitude, double instant,
                                double bandwidth_ghz) {
  std::vector<double> kernel(kNoiseTaps, 0.0);
  for (size_t i = 0; i < frequency.size(); ++i) {
    const double f = frequency[i];
    const double u = bandwidth_ghz > 0.0 ? f * kSampleRateGhz / bandwidth_ghz : 0.0;
    std::complex<double> phasor = amplitude[i] / std::complex<double>(1.0, u) *
                                  std::polar(1.0, 2.0 * M_PI * f * (instant - kNoiseHalf));
    const std::complex<double> step = std::polar(1.0, 2.0 * M_PI * f);
    for (int k = 0; k < kNoiseTaps; ++k) {
      kernel[k] += phasor.real();
      phasor *= step;
    }
  }
  for (int k = 0; k < kNoiseTaps; ++k) {
    const double x = M_PI * (k - kNoiseHalf) / (kNoiseHalf + 1);
    kernel[k] *= 2.0 / kNoiseGrid * (0.42 + 0.5 * std::cos(x) + 0.08 * std::cos(2.0 * x));
  }
  return kernel;
}

double distance_to_multiple(double value, double step) {
  const double r = std::fmod(std::fabs(value), step);
  return std::min(r, step - r);
}

}  // namespace

uint64_t Random::next() {
  state_ += 0x9E3779B97F4A7C15ull;
  uint64_t z = state_;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

double Random::uniform() { return static_cast<double>(next() >> 11) * 0x1.0p-53; }

double Random::gaussian() {
  double u1 = uniform();
  const double u2 = uniform();
  if (u1 < 1e-300) u1 = 1e-300;
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

double dbfs_amplitude(double dbfs) { return 2048.0 * std::pow(10.0, dbfs / 20.0); }

std::vector<Tone> make_multitone(double low, double high, double rms_lsb, int count,
                                 Random& random) {
  // a pair closer than this to a multiple of fs/16 stays fixed over a 2^16-word block
  const double guard = 2e-4;
  const double amplitude = rms_lsb * std::sqrt(2.0 / count);
  const double width = (high - low) / count;
  std::vector<Tone> tones;
  for (int i = 0; i < count; ++i) {
    for (int attempt = 0;; ++attempt) {
      const double f = low + width * (i + random.uniform());
      bool ok = distance_to_multiple(f, 1.0 / 32) > guard;
      for (const Tone& other : tones) {
        ok = ok && distance_to_multiple(f - other.frequency, 1.0 / 16) > guard &&
             distance_to_multiple(f + other.frequency, 1.0 / 16) > guard;
      }
      if (ok || attempt > 1000) {
        tones.push_back({f, amplitude, 2.0 * M_PI * random.uniform()});
        break;
      }
    }
  }
  return tones;
}

std::vector<Tone> make_noise(double low, double high, double rms_lsb, int count, Random& random) {
  const double amplitude = rms_lsb * std::sqrt(2.0 / count);
  std::vector<Tone> tones;
  for (int i = 0; i < count; ++i)
    tones.push_back({low + (high - low) * random.uniform(), amplitude, 2.0 * M_PI * random.uniform()});
  return tones;
}

Plant::Plant(int slots) : slots_(slots), lanes_(slots) {
  gauss_table_.resize(1 << kGaussBits);
  double square = 0.0;
  for (int i = 0; i < (1 << kGaussBits); ++i) {
    gauss_table_[i] = static_cast<float>(inverse_normal((i + 0.5) / (1 << kGaussBits)));
    square += double(gauss_table_[i]) * gauss_table_[i];
  }
  gauss_rms_ = std::sqrt(square / (1 << kGaussBits));
  seed(1);
}

// the band noise has a stream of its own, seeded through a hash so that it does not run into the
// lane noise
void Plant::seed(uint64_t seed) {
  random_ = Random(seed);
  band_random_ = Random(Random(seed ^ 0x6A09E667F3BCC908ull).next());
  white_next_ = white_.size();
}

void Plant::set_lane(int slot, const Lane& lane) {
  lanes_[slot] = lane;
  prepared_ = false;
  band_prepared_ = false;
}

void Plant::set_tones(const std::vector<Tone>& tones) {
  tones_ = tones;
  prepared_ = false;
}

void Plant::set_band_noise(double low, double high, double rms_lsb) {
  band_low_ = low;
  band_high_ = high;
  band_rms_ = rms_lsb;
  band_prepared_ = false;
}

void Plant::restart(uint64_t word) {
  word_ = word;
  prepared_ = false;
}

// Each tone passes the lane's one-pole response and is taken at the lane's own instant
// 16 m + s + skew. The per-word rotation is exact, and the phasors are recomputed from the word
// number every few thousand words so that rounding cannot accumulate.
void Plant::prepare() {
  const int count = static_cast<int>(tones_.size());
  coef_re_.assign(slots_ * count, 0.0);
  coef_im_.assign(slots_ * count, 0.0);
  phasor_re_.assign(count, 1.0);
  phasor_im_.assign(count, 0.0);
  rotation_re_.assign(count, 1.0);
  rotation_im_.assign(count, 0.0);
  for (int s = 0; s < slots_; ++s) {
    const Lane& lane = lanes_[s];
    const double instant = s + lane.skew_ps / kSamplePeriodPs;
    for (int k = 0; k < count; ++k) {
      const Tone& tone = tones_[k];
      const double u = tone.frequency * kSampleRateGhz / lane.bandwidth_ghz;
      const std::complex<double> response = 1.0 / std::complex<double>(1.0, u);
      const std::complex<double> c =
          lane.gain * tone.amplitude * response *
          std::polar(1.0, 2.0 * M_PI * tone.frequency * instant + tone.phase);
      coef_re_[k * slots_ + s] = static_cast<float>(c.real());
      coef_im_[k * slots_ + s] = static_cast<float>(c.imag());
    }
  }
  for (int k = 0; k < count; ++k) {
    const double per_word = std::fmod(tones_[k].frequency * slots_, 1.0);
    rotation_re_[k] = std::cos(2.0 * M_PI * per_word);
    rotation_im_[k] = std::sin(2.0 * M_PI * per_word);
  }
  prepared_ = true;
}

// The rms is set on the windowed band alone, so that the window and the edges do not change it.
void Plant::prepare_band() {
  band_taps_.assign(static_cast<size_t>(slots_) * kNoiseLength, 0.0f);
  band_prepared_ = true;
  if (band_rms_ <= 0.0) return;

  std::vector<double> frequency;
  std::vector<double> amplitude;
  for (int i = 0; i < kNoiseGrid / 2; ++i) {
    const double f = (i + 0.5) / kNoiseGrid;
    const double a = band_amplitude(f, band_low_, band_high_);
    if (a > 0.0) {
      frequency.push_back(f);
      amplitude.push_back(a);
    }
  }
  double square = 0.0;
  for (double tap : band_kernel(frequency, amplitude, 0.0, 0.0)) square += tap * tap;
  const double scale = square > 0.0 ? band_rms_ / (gauss_rms_ * std::sqrt(square)) : 0.0;

  // reversed, so that each dot product runs forward over the draws
  for (int s = 0; s < slots_; ++s) {
    const Lane& lane = lanes_[s];
    const std::vector<double> kernel =
        band_kernel(frequency, amplitude, lane.skew_ps / kSamplePeriodPs, lane.bandwidth_ghz);
    for (int j = 0; j < kNoiseTaps; ++j)
      band_taps_[static_cast<size_t>(s) * kNoiseLength + j] =
          static_cast<float>(lane.gain * scale * kernel[kNoiseTaps - 1 - j]);
  }

  const size_t size = kWhiteBlock + kNoiseLength + slots_;
  if (white_.size() != size) {
    white_.assign(size, 0.0f);
    white_next_ = size;
  }
}

// keeps the draws not yet passed, then fills the rest
void Plant::refill_white() {
  const size_t kept = white_.size() - white_next_;
  std::copy(white_.begin() + white_next_, white_.end(), white_.begin());
  uint64_t bits = 0;
  for (size_t i = kept; i < white_.size(); ++i) {
    const size_t part = (i - kept) % kGaussPerDraw;
    if (part == 0) bits = band_random_.next();
    white_[i] = gauss_table_[(bits >> (kGaussBits * part)) & ((1u << kGaussBits) - 1)];
  }
  white_next_ = 0;
}

void Plant::word(uint16_t* out, int* overrange) {
  if (!prepared_ || word_ % kPhaseRefresh == 0) {
    if (!prepared_) prepare();
    for (size_t k = 0; k < tones_.size(); ++k) {
      const double cycles = std::fmod(tones_[k].frequency * slots_ * static_cast<double>(word_), 1.0);
      phasor_re_[k] = std::cos(2.0 * M_PI * cycles);
      phasor_im_[k] = std::sin(2.0 * M_PI * cycles);
    }
  }

  // Tone by tone over the slots, which vectorizes. Single precision costs far less than the
  // plant noise.
  std::array<float, 64> values{};
  for (size_t k = 0; k < tones_.size(); ++k) {
    const float* re = &coef_re_[k * slots_];
    const float* im = &coef_im_[k * slots_];
    const float pr = static_cast<float>(phasor_re_[k]);
    const float pi = static_cast<float>(phasor_im_[k]);
    for (int s = 0; s < slots_; ++s) values[s] += re[s] * pr - im[s] * pi;
  }

  // band noise, slot s of this word being draw white_next_ + s + kNoiseHalf
  if (!band_prepared_) prepare_band();
  if (band_rms_ > 0.0) {
    if (white_next_ + slots_ + kNoiseLength > white_.size()) refill_white();
    for (int s = 0; s < slots_; ++s) {
      const float* taps = &band_taps_[static_cast<size_t>(s) * kNoiseLength];
      const float* draws = &white_[white_next_ + s];
      float partial[kNoisePartials] = {};
      for (int j = 0; j < kNoiseLength; j += kNoisePartials)
        for (int k = 0; k < kNoisePartials; ++k) partial[k] += taps[j + k] * draws[j + k];
      float sum = 0.0f;
      for (float p : partial) sum += p;
      values[s] += sum;
    }
    white_next_ += slots_;
  }

  int flags = 0;
  uint64_t bits = 0;
  for (int s = 0; s < slots_; ++s) {
    double value = offset_ + values[s];
    if (noise_rms_ > 0.0) {
      if (s % kGaussPerDraw == 0) bits = random_.next();
      value += noise_rms_ * gauss_table_[(bits >> (kGaussBits * (s % kGaussPerDraw))) &
                                         ((1u << kGaussBits) - 1)];
    }
    // truncation of a positive value is the floor
    const double shifted = std::min(std::max(value + 2048.5 + kCodes, 0.0), 3.0 * kCodes);
    const int code = static_cast<int>(shifted) - kCodes;
    const int clipped = std::min(std::max(code, 0), kCodes - 1);
    int sample = clipped * 16;
    if (inl_format_ && (clipped == 0 || clipped == kCodes - 1)) {
      flags |= 1 << s;
      sample = clipped == 0 ? 8 : (kCodes - 1) * 16 - 8;
    }
    out[s] = static_cast<uint16_t>(sample);
  }
  if (overrange != nullptr) *overrange = flags;

  for (size_t k = 0; k < tones_.size(); ++k) {
    const double re = phasor_re_[k] * rotation_re_[k] - phasor_im_[k] * rotation_im_[k];
    phasor_im_[k] = phasor_re_[k] * rotation_im_[k] + phasor_im_[k] * rotation_re_[k];
    phasor_re_[k] = re;
  }
  ++word_;
}

}  // namespace ost_skew
