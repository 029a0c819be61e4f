#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <vector>

#include "ost_skew_model.h"
#include "ost_skew_plant.h"
#include "svdpi.h"

using ost_skew::Model;
using ost_skew::ModelConfig;
using ost_skew::Plant;
using ost_skew::PortsIn;
using ost_skew::PortsOut;

namespace {

std::unique_ptr<Model> model;
std::unique_ptr<Plant> plant;
ModelConfig config;
PortsOut expected;
ost_skew::Random generator(1);
ost_skew::Random plant_generator(1);
std::vector<ost_skew::Tone> tones;
std::vector<double> capture;

// magnitude of one DFT bin of the capture
double bin_magnitude(int bin) {
  const double step = 2 * M_PI * bin / double(capture.size());
  double real = 0;
  double imag = 0;
  for (size_t n = 0; n < capture.size(); n++) {
    real += capture[n] * std::cos(step * double(n));
    imag -= capture[n] * std::sin(step * double(n));
  }
  return std::hypot(real, imag);
}

uint32_t word_of(const svBitVecVal* vector, int index) { return vector[index]; }

}  // namespace

extern "C" {

void skew_model_open(int slots, int half_taps, int tuser_w) {
  config.slots = slots;
  config.half_taps = half_taps;
  config.tuser_w = tuser_w;
  model.reset(new Model(config));
  plant.reset(new Plant(slots));
}

// inputs of one cycle, expected outputs of the same cycle
void skew_model_step(int rst_n, int valid, const svBitVecVal* data, const svBitVecVal* user,
                     int boundary, int psel, int penable, int pwrite, int paddr, int pwdata,
                     int* out_valid, svBitVecVal* out_data, svBitVecVal* out_user,
                     int* out_ready, int* out_slverr, int* out_read_done, int* out_irq) {
  PortsIn in;
  in.rst_n = rst_n;
  in.valid = valid;
  in.data.resize(config.slots);
  for (int s = 0; s < config.slots; s++)
    in.data[s] = uint16_t(word_of(data, s / 2) >> (16 * (s % 2)));
  in.user.resize((config.tuser_w + 31) / 32);
  for (size_t i = 0; i < in.user.size(); i++) in.user[i] = word_of(user, int(i));
  in.boundary = boundary;
  in.psel = psel;
  in.penable = penable;
  in.pwrite = pwrite;
  in.paddr = uint32_t(paddr);
  in.pwdata = uint32_t(pwdata);
  model->cycle(in, expected);

  *out_valid = expected.valid;
  for (int i = 0; i < 8; i++) out_data[i] = 0;
  for (int s = 0; s < config.slots; s++)
    out_data[s / 2] |= uint32_t(expected.data[s]) << (16 * (s % 2));
  out_user[0] = 0;
  out_user[1] = 0;
  for (size_t i = 0; i < expected.user.size() && i < 2; i++) out_user[i] = expected.user[i];
  *out_ready = expected.ready;
  *out_slverr = expected.slverr;
  *out_read_done = expected.read_done;
  *out_irq = expected.irq;
}

int skew_model_read_match(int prdata) {
  for (uint32_t value : expected.read_values)
    if (value == uint32_t(prdata)) return 1;
  return 0;
}

int skew_model_read_expected() {
  return expected.read_values.empty() ? 0 : int(expected.read_values.front());
}

long long skew_model_out_index() { return (long long)expected.word_index; }

// model state for sequencing a test
long long skew_model_query(int what) {
  switch (what) {
    case 0:
      return (long long)model->now();
    case 1:
      return model->armed();
    case 2:
      return model->update_busy();
    case 3:
      return model->block_running();
    case 4:
      return model->generation();
    case 5:
      return (long long)model->commits();
    case 6:
      return (long long)model->results().size();
    case 7:
      return model->results().empty() ? 0 : int(model->results().back().code);
    case 8:
      return model->cycles_to_result();
    default:
      return 0;
  }
}

int skew_model_reg(int addr) { return int(model->reg(uint32_t(addr))); }

int skew_model_result_code(int index) { return int(model->results()[index].code); }

long long skew_law_signed_ratio(long long dividend, long long divisor) {
  return ost_skew::signed_ratio(dividend, divisor);
}

// seeded random numbers for the testbench
void skew_random_seed(int seed) { generator = ost_skew::Random(uint64_t(seed) * 0x9E3779B97F4A7C15ull + 1); }

int skew_random(int range) { return range <= 0 ? 0 : int(generator.next() % uint64_t(range)); }

int skew_random_word() { return int(uint32_t(generator.next())); }

// plant
void skew_plant_seed(int seed) {
  plant->seed(uint64_t(seed));
  plant_generator = ost_skew::Random(uint64_t(seed) * 7919 + 3);
}

// lanes drawn uniformly within the given bounds
void skew_plant_random_lanes(double skew_ps, double bandwidth_fraction, double gain_fraction) {
  for (int s = 0; s < config.slots; s++) {
    ost_skew::Lane lane;
    lane.skew_ps = skew_ps * (2 * plant_generator.uniform() - 1);
    lane.bandwidth_ghz =
        ost_skew::kNominalBandwidthGhz * (1 + bandwidth_fraction * (2 * plant_generator.uniform() - 1));
    lane.gain = 1 + gain_fraction * (2 * plant_generator.uniform() - 1);
    plant->set_lane(s, lane);
  }
}

// one lane set exactly, the bandwidth as a fraction above the nominal
void skew_plant_set_lane(int slot, double skew_ps, double bandwidth_fraction,
                         double gain_fraction) {
  ost_skew::Lane lane;
  lane.skew_ps = skew_ps;
  lane.bandwidth_ghz = ost_skew::kNominalBandwidthGhz * (1 + bandwidth_fraction);
  lane.gain = 1 + gain_fraction;
  plant->set_lane(slot, lane);
}

double skew_plant_bandwidth_fraction(int slot) {
  return plant->lane(slot).bandwidth_ghz / ost_skew::kNominalBandwidthGhz - 1;
}

double skew_plant_skew_ps(int slot) { return plant->lane(slot).skew_ps; }

void skew_plant_noise(double rms_lsb) { plant->set_noise(rms_lsb); }

void skew_plant_offset(double lsb) { plant->set_offset(lsb); }

void skew_plant_inl_format(int on) { plant->set_inl_format(on); }

void skew_plant_clear_tones() { tones.clear(); }

void skew_plant_add_tone(double frequency, double amplitude, double phase) {
  ost_skew::Tone tone;
  tone.frequency = frequency;
  tone.amplitude = amplitude;
  tone.phase = phase;
  tones.push_back(tone);
}

void skew_plant_add_multitone(double low, double high, double rms_lsb, int count) {
  const std::vector<ost_skew::Tone> more =
      ost_skew::make_multitone(low, high, rms_lsb, count, plant_generator);
  tones.insert(tones.end(), more.begin(), more.end());
}

void skew_plant_band_noise(double low, double high, double rms_lsb) {
  plant->set_band_noise(low, high, rms_lsb);
}

double skew_plant_dbfs(double dbfs) { return ost_skew::dbfs_amplitude(dbfs); }

void skew_plant_start() {
  plant->set_tones(tones);
  plant->restart(0);
}

void skew_plant_word(svBitVecVal* data, int* overrange) {
  uint16_t samples[16] = {};
  plant->word(samples, overrange);
  for (int i = 0; i < 8; i++) data[i] = 0;
  for (int s = 0; s < config.slots; s++) data[s / 2] |= uint32_t(samples[s]) << (16 * (s % 2));
}

}  // extern "C"

extern "C" {

void skew_spur_clear() { capture.clear(); }

void skew_spur_push(const svBitVecVal* data) {
  for (int s = 0; s < config.slots; s++)
    capture.push_back(double(uint16_t(data[s / 2] >> (16 * (s % 2)))) - 32768.0);
}

// the capture as little-endian unsigned 12.4 samples, the spur script's format
int skew_spur_save(const char* path) {
  FILE* file = std::fopen(path, "wb");
  if (!file) return 0;
  for (double sample : capture) {
    const uint16_t value = uint16_t(int(sample) + 32768);
    const unsigned char bytes[2] = {uint8_t(value & 0xFF), uint8_t(value >> 8)};
    std::fwrite(bytes, 1, 2, file);
  }
  std::fclose(file);
  return 1;
}

// worst spur at k fs/SLOTS +/- fin, relative to the sine, in dBc
double skew_spur_worst(int bin, int samples) {
  if (int(capture.size()) != samples) return 0.0;
  const double carrier = bin_magnitude(bin);
  const int step = samples / config.slots;
  double worst = -300.0;
  for (int k = 1; k < config.slots; k++) {
    for (int sign : {-1, 1}) {
      int spur = ((k * step + sign * bin) % samples + samples) % samples;
      if (spur > samples / 2) spur = samples - spur;
      if (spur == 0 || spur == bin) continue;
      const double level = 20 * std::log10(bin_magnitude(spur) / carrier + 1e-30);
      worst = std::max(worst, level);
    }
  }
  return worst;
}

}  // extern "C"
