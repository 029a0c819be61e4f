#include <chrono>
#include <cmath>
#include <complex>
#include <cstdio>
#include <algorithm>
#include <vector>

#include "ost_skew_plant.h"

using namespace ost_skew;

namespace {

constexpr int kSlots = 16;
constexpr double kFlatGhz = 1e12;

bool all_passed = true;

void check(bool condition, const char* what) {
  std::printf("  %s: %s\n", condition ? "ok" : "FAILED", what);
  all_passed = all_passed && condition;
}

double noise_rms() { return dbfs_amplitude(-12.0) / std::sqrt(2.0); }

void flat_lanes(Plant& plant) {
  for (int s = 0; s < kSlots; ++s) {
    Lane lane;
    lane.bandwidth_ghz = kFlatGhz;
    plant.set_lane(s, lane);
  }
}

// samples in LSB about mid-scale, slot order
std::vector<double> take(Plant& plant, int words) {
  std::vector<double> samples(static_cast<size_t>(words) * kSlots);
  uint16_t word[kSlots];
  for (int w = 0; w < words; ++w) {
    plant.word(word, nullptr);
    for (int s = 0; s < kSlots; ++s) samples[size_t(w) * kSlots + s] = word[s] / 16.0 - 2048.0;
  }
  return samples;
}

double band_power(double f, double low, double high) {
  const double edge = kNoiseEdge;
  if (f <= low - edge / 2 || f >= high + edge / 2) return 0.0;
  double power = 1.0;
  if (f < low + edge / 2) power *= 0.5 - 0.5 * std::cos(M_PI * (f - low + edge / 2) / edge);
  if (f > high - edge / 2) power *= 0.5 + 0.5 * std::cos(M_PI * (f - high + edge / 2) / edge);
  return power;
}

// E[x(a) x(b)] for lanes a and b of one word, from the band's spectrum at the requested rms
double expected_product(const Lane& a, int slot_a, const Lane& b, int slot_b, double low,
                        double high, double rms) {
  const int steps = 200000;
  double total = 0.0;
  double weight = 0.0;
  const double lag = (slot_a + a.skew_ps / kSamplePeriodPs) - (slot_b + b.skew_ps / kSamplePeriodPs);
  for (int i = 0; i < steps; ++i) {
    const double f = 0.5 * (i + 0.5) / steps;
    const double p = band_power(f, low, high);
    if (p == 0.0) continue;
    const std::complex<double> ha = 1.0 / std::complex<double>(1.0, f * kSampleRateGhz / a.bandwidth_ghz);
    const std::complex<double> hb = 1.0 / std::complex<double>(1.0, f * kSampleRateGhz / b.bandwidth_ghz);
    total += p * (ha * std::conj(hb) * std::polar(1.0, 2.0 * M_PI * f * lag)).real();
    weight += p;
  }
  return a.gain * b.gain * rms * rms * total / weight;
}

// power spectrum of the interleaved stream by Welch's method, Hann window
std::vector<double> spectrum(const std::vector<double>& samples, int size) {
  std::vector<double> window(size);
  for (int n = 0; n < size; ++n) window[n] = 0.5 - 0.5 * std::cos(2.0 * M_PI * n / size);
  std::vector<double> power(size / 2 + 1, 0.0);
  std::vector<std::complex<double>> data(size);
  int bits = 0;
  while ((1 << bits) < size) ++bits;
  for (size_t start = 0; start + size <= samples.size(); start += size) {
    for (int n = 0; n < size; ++n) {
      int reversed = 0;
      for (int b = 0; b < bits; ++b) reversed |= ((n >> b) & 1) << (bits - 1 - b);
      data[reversed] = samples[start + n] * window[n];
    }
    for (int length = 2; length <= size; length *= 2) {
      const std::complex<double> step = std::polar(1.0, -2.0 * M_PI / length);
      for (int i = 0; i < size; i += length) {
        std::complex<double> twiddle = 1.0;
        for (int k = 0; k < length / 2; ++k) {
          const std::complex<double> even = data[i + k];
          const std::complex<double> odd = data[i + k + length / 2] * twiddle;
          data[i + k] = even + odd;
          data[i + k + length / 2] = even - odd;
          twiddle *= step;
        }
      }
    }
    for (int k = 0; k <= size / 2; ++k) power[k] += std::norm(data[k]);
  }
  return power;
}

double words_per_second(Plant& plant, int words) {
  uint16_t word[kSlots];
  const auto start = std::chrono::steady_clock::now();
  for (int w = 0; w < words; ++w) plant.word(word, nullptr);
  const std::chrono::duration<double> elapsed = std::chrono::steady_clock::now() - start;
  return words / elapsed.count();
}

}  // namespace

int main() {
  const double rms = noise_rms();

  // rms and distribution
  const double bands[][2] = {{0.02, 0.4}, {0.02, 0.2}, {0.2, 0.45}, {0.05, 0.45}, {0.1, 0.4}};
  for (const auto& band : bands) {
    Plant plant(kSlots);
    plant.seed(3);
    flat_lanes(plant);
    plant.set_band_noise(band[0], band[1], rms);
    const std::vector<double> samples = take(plant, 1 << 18);
    double mean = 0.0;
    for (double v : samples) mean += v / samples.size();
    double square = 0.0;
    double fourth = 0.0;
    for (double v : samples) {
      square += (v - mean) * (v - mean) / samples.size();
      fourth += std::pow(v - mean, 4) / samples.size();
    }
    const double measured = std::sqrt(square);
    const double kurtosis = fourth / (square * square);
    std::printf("band %.2f to %.2f fs: rms %.2f LSB for %.2f, kurtosis %.3f\n", band[0], band[1],
                measured, rms, kurtosis);
    check(std::fabs(measured / rms - 1.0) < 0.02, "rms within 2% of the request");
    check(std::fabs(kurtosis - 3.0) < 0.05, "kurtosis of a Gaussian");
  }

  // under a tone, the powers add
  {
    Plant plant(kSlots);
    plant.seed(4);
    flat_lanes(plant);
    const double amplitude = dbfs_amplitude(-3.0);
    plant.set_tones({{0.1371, amplitude, 0.2}});
    plant.set_band_noise(0.02, 0.4, amplitude / std::sqrt(2.0) / 10.0);
    const std::vector<double> samples = take(plant, 1 << 18);
    double square = 0.0;
    for (double v : samples) square += v * v / samples.size();
    const double expected = amplitude / std::sqrt(2.0) * std::sqrt(1.01);
    std::printf("tone at -3 dBFS, noise 20 dB below: rms %.2f LSB for %.2f\n", std::sqrt(square),
                expected);
    check(std::fabs(std::sqrt(square) / expected - 1.0) < 0.002, "tone and noise powers add");
  }

  // spectrum of identical flat lanes
  {
    const double low = 0.1;
    const double high = 0.35;
    const int size = 1024;
    Plant plant(kSlots);
    plant.seed(5);
    flat_lanes(plant);
    plant.set_band_noise(low, high, rms);
    const std::vector<double> power = spectrum(take(plant, 1 << 20), size);
    double level = 0.0;
    int count = 0;
    for (int k = 0; k <= size / 2; ++k) {
      const double f = double(k) / size;
      if (f > low + kNoiseEdge && f < high - kNoiseEdge) {
        level += power[k];
        ++count;
      }
    }
    level /= count;
    double ripple = 0.0;
    double stop = -300.0;
    for (int k = 1; k <= size / 2; ++k) {
      const double f = double(k) / size;
      const double db = 10.0 * std::log10(power[k] / level + 1e-30);
      if (f > low + kNoiseEdge && f < high - kNoiseEdge) ripple = std::max(ripple, std::fabs(db));
      if (f < low - kNoiseEdge / 2 - 0.03 || f > high + kNoiseEdge / 2 + 0.03)
        stop = std::max(stop, db);
    }
    std::printf("band %.2f to %.2f fs: in-band ripple %.3f dB, largest outside %.1f dB\n", low,
                high, ripple, stop);
    check(ripple < 0.25, "flat within 0.25 dB inside the band");
    check(stop < -50.0, "50 dB down from 0.03 fs beyond the edges");
  }

  // products of neighbouring lanes against the band's autocorrelation, with a late lane, a slow
  // lane and a strong lane
  {
    const double low = 0.02;
    const double high = 0.4;
    const double skew_ps = 10.0;
    const int words = 1 << 22;
    Plant plant(kSlots);
    plant.seed(6);
    std::vector<Lane> lanes(kSlots);
    lanes[1].skew_ps = skew_ps;
    lanes[5].bandwidth_ghz = 0.9 * kNominalBandwidthGhz;
    lanes[9].gain = 1.02;
    for (int s = 0; s < kSlots; ++s) plant.set_lane(s, lanes[s]);
    plant.set_band_noise(low, high, rms);
    std::vector<double> product(kSlots, 0.0);
    uint16_t word[kSlots];
    for (int w = 0; w < words; ++w) {
      plant.word(word, nullptr);
      for (int s = 0; s + 1 < kSlots; ++s)
        product[s] += (word[s] / 16.0 - 2048.0) * (word[s + 1] / 16.0 - 2048.0) / words;
    }
    int outside = 0;
    for (int s = 0; s + 1 < kSlots; ++s) {
      const double expected = expected_product(lanes[s], s, lanes[s + 1], s + 1, low, high, rms);
      const double sigma = std::sqrt((rms * rms * rms * rms + expected * expected) / words);
      if (std::fabs(product[s] - expected) > 5.0 * sigma) {
        std::printf("  slots %d and %d: %.2f, expected %.2f\n", s, s + 1, product[s], expected);
        ++outside;
      }
    }
    check(outside == 0, "every neighbour product within 5 sigma of the band's");

    // the delay of lane 1 from the difference of its two products
    const Lane nominal;
    auto difference = [&](double delay) {
      Lane late;
      late.skew_ps = delay * kSamplePeriodPs;
      return expected_product(nominal, 0, late, 1, low, high, rms) -
             expected_product(late, 1, nominal, 2, low, high, rms);
    };
    const double measured = product[0] - product[1];
    double below = -0.4;
    double above = 0.4;
    const bool rising = difference(above) > difference(below);
    for (int i = 0; i < 40; ++i) {
      const double middle = 0.5 * (below + above);
      if ((difference(middle) < measured) == rising)
        below = middle;
      else
        above = middle;
    }
    const double delay_ps = 0.5 * (below + above) * kSamplePeriodPs;
    std::printf("lane 1 late by %.3f ps for %.3f ps\n", delay_ps, skew_ps);
    check(std::fabs(delay_ps - skew_ps) < 0.02 * skew_ps, "delay within 2% from the products");
  }

  // reproducible from the seed
  {
    Plant first(kSlots);
    Plant second(kSlots);
    Plant other(kSlots);
    first.seed(7);
    second.seed(7);
    other.seed(8);
    for (Plant* plant : {&first, &second, &other}) plant->set_band_noise(0.02, 0.4, rms);
    const std::vector<double> a = take(first, 4096);
    check(a == take(second, 4096), "the same words from the same seed");
    check(a != take(other, 4096), "other words from another seed");
  }

  // speed, for the record
  {
    Plant noise(kSlots);
    noise.set_band_noise(0.02, 0.4, rms);
    Plant multitone(kSlots);
    Random random(1);
    multitone.set_tones(make_multitone(0.02, 0.4, rms, 32, random));
    std::printf("words a second: %.0f with band noise, %.0f with 32 tones\n",
                words_per_second(noise, 1 << 21), words_per_second(multitone, 1 << 21));
  }

  std::printf("%s plant check\n", all_passed ? "PASS" : "FAIL");
  return all_passed ? 0 : 1;
}
