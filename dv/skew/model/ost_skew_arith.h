#pragma once

#include <array>
#include <cstdint>
#include <vector>

namespace ost_skew {

constexpr int kMaxSlots = 16;
constexpr int kLags = 3;
constexpr int kSensKinds = 8;
constexpr int kKinds = 3;
constexpr int kMidScale = 32768;

constexpr int kGainFrac = 20;
constexpr int kDelayFrac = 18;
constexpr int kBwFrac = 17;
constexpr int kParamMax = 32767;

struct Config {
  int slots = 16;
  int half_taps = 8;
};

// one value a slot, zero is the identity
struct ParamSet {
  std::vector<int16_t> gain;
  std::vector<int16_t> delay;
  std::vector<int16_t> bw;

  ParamSet() = default;
  explicit ParamSet(int slots) : gain(slots, 0), delay(slots, 0), bw(slots, 0) {}
  std::vector<int16_t>& kind(int k) { return k == 0 ? gain : (k == 1 ? delay : bw); }
  const std::vector<int16_t>& kind(int k) const { return k == 0 ? gain : (k == 1 ? delay : bw); }
  bool operator==(const ParamSet& other) const {
    return gain == other.gain && delay == other.delay && bw == other.bw;
  }
  bool operator!=(const ParamSet& other) const { return !(*this == other); }
};

// Corrects one word. prev and next are the neighbouring input words, null or flagged not
// contiguous where the gap rule drops the filter terms. d_term and e_term receive D(n) and E(n)
// as used (0 where dropped and in bypass), 19-bit signed.
void correct_word(const Config& config, const uint16_t* prev, const uint16_t* cur,
                  const uint16_t* next, bool prev_contiguous, bool next_contiguous,
                  const ParamSet& params, bool bypass, uint16_t* out, int32_t* d_term,
                  int32_t* e_term);

// the update law's divider and its signed form
int64_t ratio(int64_t dividend, int64_t divisor);
int64_t signed_ratio(int64_t dividend, int64_t divisor);

// statistics operands
int32_t operand_output(uint16_t y);
int32_t operand_d(int32_t d);
int32_t operand_e(int32_t e);

struct BlockStats {
  std::array<std::array<int64_t, kMaxSlots>, kLags> lag{};
  std::array<int64_t, kMaxSlots> sum{};
  std::array<int64_t, kMaxSlots> parity{};
  std::array<int64_t, kSensKinds> sens{};
  uint32_t clip = 0;
  uint32_t words = 0;
};

// One block of 2^block_log2 words: prime() with the primer word, then add() for each accumulated
// word. clip_flags has bit s set for a clip-flagged input sample in slot s.
class BlockAccumulator {
 public:
  void prime(const Config& config, int block_log2, const uint16_t* out, const int32_t* d,
             const int32_t* e);
  void add(const uint16_t* out, const int32_t* d, const int32_t* e, int clip_flags);
  const BlockStats& stats() const { return stats_; }

 private:
  Config config_;
  int segment_log2_ = 0;
  BlockStats stats_;
  std::array<int32_t, kMaxSlots> last_v_{};
  std::array<int32_t, kMaxSlots> last_e_{};
};

enum class Code {
  None = 0,
  Updated = 1,
  Narrowband = 2,
  Discarded = 3,
  Clipping = 4,
  LowActivity = 5,
  Locked = 6
};

// register fields at their reset values
struct UpdateSettings {
  uint32_t lim_clip = 0x0010;
  uint32_t lim_activity = 256;
  uint32_t lim_locked = 0x0500;
  uint32_t lim_narrow = 0x0100;
  uint32_t lim_regular = 0x051F;
  uint32_t lim_converged = 256;
  uint32_t conv_blocks = 8;
  uint32_t mu_acq = 128;
  uint32_t mu_track = 2;
  uint32_t mu_bw = 2;
  uint32_t acq_blocks = 64;
  uint32_t clamp_gain = 0x7FFF;
  uint32_t clamp_delay = 0x7FFF;
  uint32_t clamp_bw = 0x7FFF;
};

// cleared by rst_n and by a restart
struct UpdateState {
  uint32_t used_blocks = 0;
  uint32_t converged_run = 0;
  bool converged = false;
  bool clamped = false;
};

// Intermediate values of one update, named as in the numerics reference, for a unit bench that
// compares the RTL stage by stage. Slot arrays use the first SLOTS entries and pattern arrays the
// entries 1 to SLOTS/2.
struct UpdateTrace {
  // checks
  int64_t mean_power = 0;     // M
  int64_t grand_mean = 0;     // G
  int64_t activity = 0;       // A
  int64_t spread_sum = 0;     // V_S
  int64_t spread_parity = 0;  // V_P
  int64_t lock_bound = 0;     // LIM_LOCKED x (A >>> L)

  // slot errors e_l(s) and their means m_l
  std::array<std::array<int64_t, kMaxSlots>, kLags> error{};
  std::array<int64_t, kLags> error_mean{};

  // sensitivities
  int64_t a = 0;
  int64_t c1 = 0;
  int64_t c1p = 0;
  int64_t c2 = 0;
  int64_t c2p = 0;
  int64_t k1 = 0;
  int64_t k2 = 0;
  int64_t b1 = 0;
  int64_t b1p = 0;
  int64_t b2 = 0;
  int64_t b2p = 0;
  int64_t kappa = 0;
  std::array<int64_t, 3> phi{};
  bool delay_hold = false;

  // pattern response
  std::array<int64_t, kMaxSlots / 2 + 1> response_re{};
  std::array<int64_t, kMaxSlots / 2 + 1> response_im{};
  std::array<int64_t, kMaxSlots / 2 + 1> response_power{};
  bool narrow = false;

  // bandwidth
  std::array<int64_t, kMaxSlots> free_of_delay{};  // f(s)
  std::array<int64_t, kMaxSlots / 2 + 1> f_re{};
  std::array<int64_t, kMaxSlots / 2 + 1> f_im{};
  std::array<int64_t, kMaxSlots / 2 + 1> regularized{};  // D(v)
  std::array<int64_t, kMaxSlots / 2 + 1> reciprocal{};  // R(v)
  std::array<int64_t, kMaxSlots / 2 + 1> inverse_re{};  // H(v)
  std::array<int64_t, kMaxSlots / 2 + 1> inverse_im{};
  std::array<int64_t, kMaxSlots / 2 + 1> estimate_re{};  // B(v)
  std::array<int64_t, kMaxSlots / 2 + 1> estimate_im{};

  // residuals gamma, tau and beta, relative
  std::array<int64_t, kMaxSlots> spacing{};
  std::array<std::array<int64_t, kMaxSlots>, kKinds> residual{};

  // steps in parameter LSB: after the loop gain, the mean, after the mean is removed
  uint32_t mu = 0;
  uint32_t mu_bw = 0;
  std::array<std::array<int64_t, kMaxSlots>, kKinds> step{};
  std::array<int64_t, kKinds> step_mean{};
  std::array<std::array<int64_t, kMaxSlots>, kKinds> centred_step{};
  int64_t largest_step = 0;
};

struct UpdateResult {
  Code code = Code::None;
  ParamSet next;
  bool clamped_now = false;
  bool converged_rise = false;
  UpdateTrace trace;
};

// Checks in order, then the update law. A block that is not used returns next == live and leaves
// state unchanged. DISCARDED is never returned here: a cut block never reaches the update.
UpdateResult update(const Config& config, const BlockStats& stats, int block_log2,
                    const ParamSet& live, const UpdateSettings& settings, UpdateState& state);

}  // namespace ost_skew
