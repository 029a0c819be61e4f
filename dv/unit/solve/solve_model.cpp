// reference of the statistics pass, matching, the absolute-mode levels and the build, written from
// the numerics document
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

namespace {

constexpr int kCodes = 4096;
constexpr int kWords = kCodes / 2;

enum Result {
  kOk = 0,
  kClipping = 3,
  kAmplitudeLow = 4,
  kToneLocked = 5,
  kMissingCode = 6,
  kLowBinCount = 7,
  kNonMonotonic = 9,
  kInlLimit = 10,
};

struct State {
  std::vector<uint64_t> target = std::vector<uint64_t>(kCodes, 0);
  std::vector<uint64_t> reference = std::vector<uint64_t>(kCodes, 0);
  std::vector<uint32_t> old_entry = std::vector<uint32_t>(kCodes, 0);
  std::vector<int32_t> curve = std::vector<int32_t>(kCodes, 0);
  std::vector<uint32_t> word = std::vector<uint32_t>(kWords, 0);
  std::vector<int64_t> merged = std::vector<int64_t>(kCodes, 0);
  std::vector<uint32_t> match_bin = std::vector<uint32_t>(kCodes, 0);
  std::vector<uint32_t> match_fraction = std::vector<uint32_t>(kCodes, 0);
  std::vector<int64_t> level = std::vector<int64_t>(kCodes + 1, 0);
  std::vector<int64_t> raw_entry = std::vector<int64_t>(kCodes, 0);
  std::vector<int64_t> curve_point = std::vector<int64_t>(kCodes, 0);
  int64_t first_unit = 0;
  int64_t last_unit = 0;
  int64_t endpoint_span = 0;
  int64_t gain = 0;
  uint64_t accepted = 0;
  uint64_t overrange = 0;
  uint64_t distance = 0;
  int span_low = 0;
  int span_high = 0;
  int build_result = 0;
};

State g;

int64_t floor_div(int64_t a, int64_t b) {
  int64_t q = a / b;
  if ((a % b != 0) && ((a < 0) != (b < 0))) q--;
  return q;
}

int64_t clamp64(int64_t x, int64_t lo, int64_t hi) { return std::max(lo, std::min(hi, x)); }

// 1/32 LSB levels of reference code j, identity while the curve is not valid
int64_t level(int j, bool curve_valid) {
  if (!curve_valid) return 32LL * j - 16;
  return g.curve[j];
}

int64_t upper_level(int j, bool curve_valid) {
  if (j == kCodes - 1) return level(j, curve_valid) + 32;
  return level(j + 1, curve_valid);
}

}  // namespace

extern "C" {

void model_clear() { g = State(); }

void model_set_bin(int which, int k, long long value) {
  (which ? g.reference : g.target)[k] = static_cast<uint64_t>(value);
}

long long model_get_bin(int which, int k) {
  return static_cast<long long>((which ? g.reference : g.target)[k]);
}

void model_set_old(int k, int entry) { g.old_entry[k] = static_cast<uint32_t>(entry) & 0xFFFF; }
int model_get_old(int k) { return static_cast<int>(g.old_entry[k]); }
void model_set_curve(int j, int value) { g.curve[j] = value; }
int model_get_curve(int j) { return g.curve[j]; }
long long model_overrange() { return static_cast<long long>(g.overrange); }

long long model_accepted() {
  uint64_t n = 0;
  for (int k = 0; k < kCodes; k++) n += g.target[k];
  return static_cast<long long>(n);
}

// statistics pass; returns the result code and keeps the span
int model_stats(long long accepted, long long overrange, int lim_clip, int lim_min_span,
                int lim_dist, long long lim_min_bin, int lim_tail) {
  const uint64_t n = static_cast<uint64_t>(accepted);
  const uint64_t o = static_cast<uint64_t>(overrange);
  int first_t = -1, first_r = -1, last_r = -1;
  for (int k = 0; k < kCodes; k++) {
    if (g.target[k] > 0 && first_t < 0) first_t = k;
    if (g.reference[k] > 0) {
      if (first_r < 0) first_r = k;
      last_r = k;
    }
  }
  const int width_r = first_r < 0 ? 0 : last_r - first_r + 1;

  // tail count and span by their definitions, -1 where no code meets a bound
  const unsigned __int128 tail_product = static_cast<unsigned __int128>(n) * static_cast<uint32_t>(lim_tail);
  const int64_t t = std::max<int64_t>(1, static_cast<int64_t>(tail_product >> 16));
  std::vector<int64_t> c(kCodes + 1, 0);  // c[k+1] holds C_t(k)
  for (int k = 0; k < kCodes; k++) c[k + 1] = c[k] + static_cast<int64_t>(g.target[k]);
  int k_lo = -1, k_hi = -1;
  for (int k = 0; k < kCodes; k++) {
    if (k_lo < 0 && c[k] >= t) k_lo = k;
    if (static_cast<int64_t>(n) - c[k + 1] >= t) k_hi = k;
  }

  uint64_t ct = 0, cr = 0, dist = 0;
  bool zero_in_span = false, low_in_span = false;
  for (int k = 0; k < kCodes; k++) {
    ct += g.target[k];
    cr += g.reference[k];
    const uint64_t d = ct > cr ? ct - cr : cr - ct;
    dist = std::max(dist, d);
    if (k_lo >= 0 && k_hi >= 0 && k >= k_lo && k <= k_hi) {
      if (g.target[k] == 0) zero_in_span = true;
      if (g.target[k] < static_cast<uint64_t>(lim_min_bin)) low_in_span = true;
    }
  }
  g.distance = dist;
  g.span_low = k_lo < 0 ? 0 : k_lo;
  g.span_high = k_hi < 0 ? 0 : k_hi;
  const unsigned __int128 clip_lhs = static_cast<unsigned __int128>(o) << 16;
  const unsigned __int128 clip_rhs = static_cast<unsigned __int128>(lim_clip) * n;
  const unsigned __int128 dist_lhs = static_cast<unsigned __int128>(dist) << 16;
  const unsigned __int128 dist_rhs = static_cast<unsigned __int128>(lim_dist) * n;
  if (clip_lhs > clip_rhs) return kClipping;
  if (width_r < lim_min_span || first_t < 0 || k_lo < 0 || k_hi < 0 || k_lo > k_hi) {
    return kAmplitudeLow;
  }
  if (dist_lhs > dist_rhs) return kToneLocked;
  if (zero_in_span) return kMissingCode;
  if (low_in_span) return kLowBinCount;
  return kOk;
}

// absolute mode

constexpr int64_t kUnit = 1LL << 20;

// Q(i) = round(2^20 cos(pi i / 2048)), half up, with Q(1024) = 0
int64_t cosine_level(int i) {
  if (i >= 1024) return 0;
  return static_cast<int64_t>(std::floor(std::ldexp(std::cos(M_PI * i / 2048.0), 20) + 0.5));
}

// q(k) from C(k-1); histograms whose cumulative count reaches N give 2^20
int64_t phase_quotient(uint64_t cumulative, uint64_t n) {
  if (cumulative >= n) return kUnit;
  return static_cast<int64_t>((static_cast<unsigned __int128>(cumulative) << 20) / n);
}

int64_t unit_level(int64_t q) {
  int64_t p, s;
  if (q < kUnit / 2) {
    p = q;
    s = -1;
  } else {
    p = kUnit - q;
    s = 1;
  }
  const int i = static_cast<int>(p >> 9);
  const int64_t r = p & 511;
  if (i == 1024) return 0;
  const int64_t d = cosine_level(i) - cosine_level(i + 1);
  const int64_t c = cosine_level(i) - ((d * r) >> 9);
  return s * c;
}

// Lf(k) for k = 1 to 4095 of one histogram, on the reference's endpoints and gain
void absolute_levels(const std::vector<uint64_t> &h) {
  uint64_t c = 0;
  for (int k = 1; k < kCodes; k++) {
    c += h[k - 1];
    const int64_t v = unit_level(phase_quotient(c, g.accepted)) - g.first_unit;
    const __int128 product = static_cast<__int128>(2047) * v * g.gain;
    __int128 level = product / (static_cast<__int128>(1) << 29);
    if (product % (static_cast<__int128>(1) << 29) != 0 && product < 0) level--;
    g.level[k] = static_cast<int64_t>(level);
  }
}

long long model_distance() { return static_cast<long long>(g.distance); }
int model_span_low() { return g.span_low; }
int model_span_high() { return g.span_high; }

// matching, entries, carried-over entries and the clamp; returns the build result
int model_build(int lim_inl, int lim_clamp, int curve_valid) {
  const int k_lo = g.span_low;
  const int k_hi = g.span_high;
  std::vector<uint64_t> ct(kCodes + 1, 0), cr(kCodes + 1, 0);  // index k+1 holds C(k)
  for (int k = 0; k < kCodes; k++) {
    ct[k + 1] = ct[k] + g.target[k];
    cr[k + 1] = cr[k] + g.reference[k];
  }
  std::vector<int64_t> n(kCodes, 0);
  for (int k = k_lo; k <= k_hi; k++) {
    const uint64_t d = 2 * ct[k] + g.target[k];
    int j = 0;
    while (j < kCodes - 1 && !(2 * cr[j + 1] > d)) j++;
    const uint64_t num = d - 2 * cr[j];
    const uint64_t h = g.reference[j];
    uint64_t f;
    if (!(2 * cr[j + 1] > d)) {
      // only at bin 4095, when the reference sums to less than the target
      f = (1u << 20) - 1;
    } else {
      f = static_cast<uint64_t>((static_cast<unsigned __int128>(num) << 19) / h);
    }
    g.match_bin[k] = j;
    g.match_fraction[k] = static_cast<uint32_t>(f);
    const int64_t t = level(j, curve_valid);
    const int64_t w = clamp64(upper_level(j, curve_valid) - t, 0, (1 << 17) - 1);
    const int64_t v = t + floor_div(static_cast<int64_t>(f) * w, 1 << 20);
    const int64_t e = floor_div(v + 1, 2);
    n[k] = clamp64(e, 0, 65535);
  }
  std::vector<int64_t> a(kCodes);
  for (int k = 0; k < kCodes; k++) {
    const int64_t o = g.old_entry[k];
    if (k < k_lo) {
      a[k] = clamp64(o + n[k_lo] - static_cast<int64_t>(g.old_entry[k_lo]), 0, 65535);
    } else if (k <= k_hi) {
      a[k] = n[k];
    } else {
      a[k] = clamp64(o + n[k_hi] - static_cast<int64_t>(g.old_entry[k_hi]), 0, 65535);
    }
  }
  g.merged = a;
  bool non_monotonic = false, inl = false;
  std::vector<int64_t> b(kCodes);
  for (int k = 0; k < kCodes; k++) {
    if (k == 0 || a[k] >= b[k - 1]) {
      b[k] = a[k];
    } else if (b[k - 1] - a[k] <= lim_clamp) {
      b[k] = b[k - 1];
    } else {
      non_monotonic = true;
      b[k] = a[k];  // the entry is written unclamped, the table is refused anyway
    }
    if (k >= k_lo && k <= k_hi && std::llabs(b[k] - 16LL * k) > lim_inl) inl = true;
  }
  for (int m = 0; m < kWords; m++) {
    g.word[m] = static_cast<uint32_t>(b[2 * m]) | (static_cast<uint32_t>(b[2 * m + 1]) << 16);
  }
  g.build_result = non_monotonic ? kNonMonotonic : (inl ? kInlLimit : kOk);
  return g.build_result;
}

// statistics with the absolute additions; keeps u1, u2, D and g
int model_stats_absolute(long long accepted, long long overrange, int lim_clip, int lim_min_span,
                         int lim_dist, long long lim_min_bin, int lim_tail, int lim_end) {
  const int relative = model_stats(accepted, overrange, lim_clip, lim_min_span, lim_dist,
                                   lim_min_bin, lim_tail);
  const uint64_t n = static_cast<uint64_t>(accepted);
  g.accepted = n;
  uint64_t first = g.reference[0], last = 0;
  for (int k = 0; k < kCodes - 1; k++) last += g.reference[k];
  g.first_unit = unit_level(phase_quotient(first, n));
  g.last_unit = unit_level(phase_quotient(last, n));
  g.endpoint_span = g.last_unit - g.first_unit;
  g.gain = g.endpoint_span > kUnit ? (1LL << 40) / g.endpoint_span : 0;
  bool end_short = false;
  for (const auto *h : {&g.target, &g.reference}) {
    for (int e : {0, kCodes - 1}) {
      const unsigned __int128 lhs = static_cast<unsigned __int128>((*h)[e]) << 16;
      const unsigned __int128 rhs = static_cast<unsigned __int128>(static_cast<uint32_t>(lim_end)) * n;
      if (lhs < rhs) end_short = true;
    }
  }
  if (relative == kClipping) return kClipping;
  if (n > 0 && g.endpoint_span <= kUnit) return kClipping;
  if (relative == kAmplitudeLow || end_short) return kAmplitudeLow;
  return relative;
}

long long model_first_unit() { return g.first_unit; }
long long model_last_unit() { return g.last_unit; }
long long model_endpoint_span() { return g.endpoint_span; }
long long model_gain() { return g.gain; }
long long model_unit_level(long long q) { return unit_level(q); }
long long model_phase_quotient(long long cumulative, long long n) {
  return phase_quotient(static_cast<uint64_t>(cumulative), static_cast<uint64_t>(n));
}

// table pass: levels of the target, entries, clamp and checks; returns the build result
int model_build_absolute(int lim_inl, int lim_clamp) {
  absolute_levels(g.target);
  std::vector<int64_t> lf(kCodes + 1);
  for (int k = 1; k < kCodes; k++) lf[k] = g.level[k];
  lf[0] = lf[1] - 1024;
  lf[kCodes] = lf[kCodes - 1] + 1024;
  std::vector<int64_t> a(kCodes);
  for (int k = 0; k < kCodes; k++) {
    g.raw_entry[k] = floor_div(lf[k] + lf[k + 1] + 1088, 128);
    a[k] = clamp64(g.raw_entry[k], 0, 65535);
  }
  g.merged = a;
  bool non_monotonic = false, inl = false;
  std::vector<int64_t> b(kCodes);
  for (int k = 0; k < kCodes; k++) {
    if (k == 0 || a[k] >= b[k - 1]) {
      b[k] = a[k];
    } else if (b[k - 1] - a[k] <= lim_clamp) {
      b[k] = b[k - 1];
    } else {
      non_monotonic = true;
      b[k] = a[k];
    }
    if (k >= g.span_low && k <= g.span_high && std::llabs(b[k] - 16LL * k) > lim_inl) inl = true;
  }
  for (int m = 0; m < kWords; m++) {
    g.word[m] = static_cast<uint32_t>(b[2 * m]) | (static_cast<uint32_t>(b[2 * m + 1]) << 16);
  }
  g.build_result = non_monotonic ? kNonMonotonic : (inl ? kInlLimit : kOk);
  return g.build_result;
}

// curve pass: levels of the reference and the curve they give
void model_curve_absolute() {
  absolute_levels(g.reference);
  g.curve_point[0] = -16;
  for (int j = 1; j < kCodes; j++) g.curve_point[j] = floor_div(g.level[j] + 16, 32) + 16;
}

long long model_level(int k) { return g.level[k]; }
long long model_raw_entry(int k) { return g.raw_entry[k]; }
int model_curve_point(int j) { return static_cast<int>(g.curve_point[j]); }

int model_word(int m) { return static_cast<int>(g.word[m]); }
int model_merged(int k) { return static_cast<int>(g.merged[k]); }
int model_match_bin(int k) { return static_cast<int>(g.match_bin[k]); }
int model_match_fraction(int k) { return static_cast<int>(g.match_fraction[k]); }

// plant: sub-ADC levels with bows, steps and offsets, under a broadband input
// kind 0 random bows and steps over the full range, 1 partial range, 2 one lane offset by 2 LSB,
// 3 bows and steps under a Gaussian input with low and high at -4 and +4 sigma
void plant_histograms(int kind, int seed, int record_log2, double low, double high) {
  std::mt19937_64 rng(static_cast<uint64_t>(seed) * 7919 + 17);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  constexpr int kLanes = 16;
  std::vector<std::vector<double>> levels(kLanes, std::vector<double>(kCodes - 1));
  const int target_lane = static_cast<int>(rng() % kLanes);
  for (int lane = 0; lane < kLanes; lane++) {
    double bow = 0, step = 0, offset = 0;
    int step_code = 1 + static_cast<int>(rng() % (kCodes - 2));
    if (kind != 2) {
      bow = (unit(rng) * 2 - 1) * 3.0;
      step = unit(rng) * 3.0;
      offset = (unit(rng) * 2 - 1) * 0.5;
    } else if (lane == target_lane) {
      offset = 2.0;
    }
    for (int k = 1; k < kCodes; k++) {
      const double x = static_cast<double>(k) / kCodes;
      double inl = bow * 4 * x * (1 - x) + offset;
      if (k >= step_code) inl += step;
      levels[lane][k - 1] = k - 0.5 + inl;
    }
  }
  const uint64_t samples = 1ULL << record_log2;
  std::fill(g.target.begin(), g.target.end(), 0);
  std::fill(g.reference.begin(), g.reference.end(), 0);
  g.overrange = 0;
  auto quantize = [&](int lane, double x) {
    const auto &l = levels[lane];
    return static_cast<int>(std::upper_bound(l.begin(), l.end(), x) - l.begin());
  };
  std::normal_distribution<double> normal((low + high) / 2, (high - low) / 8);
  auto draw = [&]() {
    if (kind == 3) return normal(rng);
    // broadband: a sum of three uniform draws, flattened towards full scale
    const double u = (unit(rng) + unit(rng) + unit(rng)) / 3.0;
    const double mix = unit(rng) < 0.5 ? u : unit(rng);
    return low + (high - low) * mix;
  };
  for (uint64_t i = 0; i < samples; i++) {
    const double x = draw();
    g.target[quantize(target_lane, x)]++;
    if (x < -0.5 || x > kCodes - 0.5) g.overrange++;
    const double y = draw();
    g.reference[quantize(static_cast<int>(rng() % kLanes), y)]++;
  }
}

// sine code density: every sub-ADC with its own offset, gain and bow, the target's offset and
// gain (in LSB at the ends of the range) set apart, and a sine of the given amplitude about
// mid-scale in units of half the range
void plant_sine(int seed, int record_log2, double amplitude, double target_offset,
                double target_gain) {
  std::mt19937_64 rng(static_cast<uint64_t>(seed) * 6271 + 11);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  constexpr int kLanes = 16;
  std::vector<std::vector<double>> levels(kLanes, std::vector<double>(kCodes - 1));
  const int target_lane = static_cast<int>(rng() % kLanes);
  for (int lane = 0; lane < kLanes; lane++) {
    double bow = (unit(rng) * 2 - 1) * 1.5;
    double offset = (unit(rng) * 2 - 1) * 0.3;
    double gain = (unit(rng) * 2 - 1) * 0.3;
    if (lane == target_lane) {
      offset = target_offset;
      gain = target_gain;
    }
    for (int k = 1; k < kCodes; k++) {
      const double x = static_cast<double>(k) / kCodes;
      levels[lane][k - 1] = k - 0.5 + bow * 4 * x * (1 - x) + offset + gain * (2 * x - 1);
    }
  }
  const uint64_t samples = 1ULL << record_log2;
  std::fill(g.target.begin(), g.target.end(), 0);
  std::fill(g.reference.begin(), g.reference.end(), 0);
  g.overrange = 0;
  auto quantize = [&](int lane, double x) {
    const auto &l = levels[lane];
    return static_cast<int>(std::upper_bound(l.begin(), l.end(), x) - l.begin());
  };
  const double centre = (kCodes - 1) / 2.0;
  const double half = kCodes / 2.0 * amplitude;
  for (uint64_t i = 0; i < samples; i++) {
    const double x = centre + half * std::sin(2 * M_PI * unit(rng));
    g.target[quantize(target_lane, x)]++;
    if (x < -0.5 || x > kCodes - 0.5) g.overrange++;
    const double y = centre + half * std::sin(2 * M_PI * unit(rng));
    g.reference[quantize(static_cast<int>(rng() % kLanes), y)]++;
  }
}

// current tables: 0 identity, 1 smooth and monotonic, 2 one step down of 'drop' at code 'at'
void plant_old_table(int kind, int seed, int drop, int at) {
  std::mt19937_64 rng(static_cast<uint64_t>(seed) * 104729 + 3);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  const double bow = (unit(rng) * 2 - 1) * 2.0;
  for (int k = 0; k < kCodes; k++) {
    int64_t e = 16LL * k;
    if (kind >= 1) {
      const double x = static_cast<double>(k) / kCodes;
      e += static_cast<int64_t>(std::lround(16 * bow * 4 * x * (1 - x)));
    }
    if (kind == 2 && k >= at) e -= drop;
    g.old_entry[k] = static_cast<uint32_t>(clamp64(e, 0, 65535));
  }
}

// a monotonic curve near identity, for the memory path of the common curve
void plant_curve(int seed) {
  std::mt19937_64 rng(static_cast<uint64_t>(seed) * 31337 + 5);
  int64_t t = -16;
  for (int j = 0; j < kCodes; j++) {
    g.curve[j] = static_cast<int32_t>(t);
    t += 24 + static_cast<int64_t>(rng() % 16);
  }
}

}  // extern "C"
