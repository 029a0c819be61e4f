#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

namespace ost {

// Arrays are sized for production. A smaller build (Model::configure) uses their first lanes and
// codes.
constexpr int kModelLanes = 16;
constexpr int kTables = kModelLanes + 1;
constexpr int kEntries = 4096;
constexpr int kTableWords = kEntries / 2;
constexpr int kFractionBits = 20;
constexpr uint32_t kIndexMaskHigh = 0xFFFF;

enum SpareState {
  kSpareFree = 0,
  kSparePrevious = 1,
  kSpareBuild = 2,
  kSpareHost = 3,
  kSpareReady = 4,
  kSpareArmed = 5,
};

enum Result {
  kResultOk = 0,
  kResultResetAbort = 1,
  kResultAckTimeout = 2,
  kResultClipping = 3,
  kResultAmplitudeLow = 4,
  kResultToneLocked = 5,
  kResultMissingCode = 6,
  kResultLowBinCount = 7,
  kResultSpareBusy = 8,
  kResultNonMonotonic = 9,
  kResultInlLimit = 10,
  kResultCancelled = 11,
};

enum CommandCode {
  kCommandOk = 0,
  kCommandNotAllowed = 1,
  kCommandBusy = 2,
  kCommandNotPermutation = 3,
  kCommandMultiple = 4,
};

enum ArmKind {
  kArmBuild = 0,
  kArmHost = 1,
  kArmRevert = 2,
};

// errors reported by Model::output
enum OutputError {
  kOutputOk = 0,
  kOutputNoWord = 1,
  kOutputUnexpectedMarker = 2,
  kOutputWrongMarkerWord = 3,
  kOutputMissingMarker = 4,
};

struct Limits {
  uint32_t clip = 0x0010;
  uint32_t min_span = 256;
  uint32_t dist = 0x0800;
  uint32_t min_bin = 1;
  uint32_t inl = 0x0080;
  uint32_t clamp = 0x0004;
  uint32_t tail = 0x0040;
  uint32_t end = 0x0140;
};

struct Stats {
  uint64_t accepted = 0;
  uint64_t eligible = 0;
  uint64_t overrange = 0;
  int first_t = -1, last_t = -1, first_r = -1, last_r = -1;
  uint64_t tail = 1;
  int width_r = 0;
  int k_lo = 0, k_hi = -1;
  uint64_t dist = 0;
  bool zero_in_span = false;
  bool low_in_span = false;

  // absolute mode prepass
  int64_t u1 = 0, u2 = 0, d = 0;
  uint32_t gain = 0;
  bool end_short = false;
};

struct Word {
  std::array<uint16_t, kModelLanes> code{};  // handled codes, by sub-ADC
  uint16_t overrange = 0;                    // by sub-ADC
  std::array<uint8_t, kModelLanes> order{};  // sub-ADC of each slot
  int64_t cycle = 0;
  bool boundary = false;
  bool pulse_before = false;  // a boundary pulse without a word since the last word
};

enum CommandKind {
  kCommandClaim = 0,
  kCommandRelease = 1,
  kCommandDiscard = 2,
  kCommandCommit = 3,
  kCommandRevert = 4,
  kCommandCancel = 5,
};

uint16_t lfsr_next(uint16_t state);
bool is_permutation(const std::array<uint8_t, kModelLanes>& order, int lanes = kModelLanes);

// f of one match from num and h_r(j), numerics section Matching
uint32_t match_fraction(uint64_t num, uint64_t reference_bin);

// n(k) from the matched bin and fraction, through the common curve
int32_t curve_entry(const std::vector<int32_t>& curve, bool curve_valid, int j, uint32_t f,
                    int codes = kEntries);

// register map of the interface reference at a build's sizes
enum RegisterAccess {
  kRegisterReadWrite = 0,
  kRegisterReadOnly = 1,
  kRegisterAction = 2,
  kRegisterClear = 3,
};

struct Register {
  uint32_t offset;
  int access;
  uint32_t reset;   // value once the init sweep has ended, with no word taken and cal_ack low
  uint32_t fields;  // bits that can read 1
  uint32_t stored;  // bits that a write keeps
};

std::vector<Register> register_map(int lanes, int code_width, int bin_width);

// a field value that a write must end with PSLVERR, START left to the scheduler
bool register_refused(uint32_t offset, uint32_t value, int lanes = kModelLanes);

// absolute mode arithmetic, numerics section Absolute mode
constexpr int kGuardCycles = 16;
constexpr int kHistogramDelay = 18;
uint32_t cosine_entry(int i);
uint32_t phase_quotient(uint64_t below, uint64_t total);
int32_t unit_level(uint32_t q);
uint32_t endpoint_gain(int64_t d);
int32_t level_fraction(int64_t v, uint32_t gain);
int32_t absolute_entry(int32_t lower, int32_t upper);
int32_t curve_level(int32_t level);

class Model {
 public:
  Model();

  // sizes of the build under test, kept over resets
  void configure(int lanes, int code_width);
  void set_bin_width(int bin_width);
  int lanes() const { return lanes_; }
  int codes() const { return codes_; }
  uint32_t bin_max() const { return bin_max_; }

  // block reset and init sweep
  void reset();

  // correction path
  void set_overrange_mode(int mode) {
    overrange_mode_ = mode;
    overrange_pending_ = false;
  }
  // a write of OVR_CTRL.MODE, applied to every word presented in its access phase or later
  void schedule_overrange_mode(int mode, int64_t access_cycle);
  int overrange_mode() const { return overrange_mode_; }
  int handled_code(int code, bool overrange) const;
  bool order_apply(const std::array<uint8_t, kModelLanes>& order, int64_t effective_cycle);
  void take(int64_t cycle, const std::array<uint16_t, kModelLanes>& raw_code, uint16_t overrange,
            bool boundary);
  void idle_cycle(int64_t cycle, bool boundary);

  // a host command carried out in its command cycle, among that cycle's word and selection
  void schedule_command(int kind, int lane, int policy, uint32_t timeout, int64_t command_cycle);
  int command_result() const { return command_pending_ ? -1 : command_result_; }
  bool armed_selected() const { return armed_.active && armed_.selected; }
  int output(int64_t cycle, bool marker);
  int expected_slot(int slot) const { return out_slot_[slot]; }
  int expected_slot_overrange(int slot) const { return out_overrange_[slot]; }
  int expected_generation() const { return out_generation_; }
  int64_t output_latency() const { return out_latency_; }
  uint64_t output_index() const { return out_index_; }
  size_t pending() const { return queue_.size(); }
  int64_t oldest_cycle() const;
  uint64_t word_count() const { return history_base_ + history_.size(); }
  const Word& word_at(uint64_t index) const { return history_[index - history_base_]; }
  uint64_t first_kept_word() const { return history_base_; }

  // tables, map and commit
  uint16_t entry(int table, int code) const { return tables_[table][code]; }
  uint32_t table_word(int table, int word) const;
  int map(int lane) const { return map_[lane]; }
  int spare() const { return spare_; }
  int spare_state() const { return spare_state_; }
  int spare_lane() const { return spare_lane_; }
  int generation() const { return generation_; }
  int lane_generation(int lane) const { return lane_generation_[lane]; }
  uint64_t commit_index() const { return commit_index_; }
  int commits() const { return commits_; }
  bool armed() const { return armed_.active; }
  bool timeout_alone() const { return timeout_alone_; }

  // host commands, returning the expected CMD_STATUS code
  int command_claim();
  int command_release();
  int command_discard();
  int command_commit(int lane, int policy, int64_t arm_cycle, uint32_t timeout);
  int command_revert(int policy, int64_t arm_cycle, uint32_t timeout);
  int command_cancel();
  bool host_write(int table, int word, uint32_t data);
  void build_claim() { spare_state_ = kSpareBuild; }
  void calibration_reset();

  // calibration
  Limits& limits() { return limits_; }
  bool accumulate(uint64_t record_index, int record_log2, int target, uint16_t seed);
  int statistics(bool absolute = false);
  int build(int target);
  int calibrate(uint64_t record_index, int record_log2, int target, uint16_t seed, bool claim_ok);
  int solve_loaded(int target);
  void arm_build(int target, int policy = 0);
  uint32_t hist_bin(int select, int bin) const { return select ? hist_r_[bin] : hist_t_[bin]; }
  void set_hist(int select, int bin, uint32_t count);
  void set_counts(uint64_t accepted, uint64_t overrange) {
    stats_.accepted = accepted;
    stats_.overrange = overrange;
  }
  const Stats& stats() const { return stats_; }
  int32_t built_entry(int code) const { return built_[code]; }
  int32_t new_entry(int code) const { return new_entry_[code]; }
  void set_curve(const std::vector<int32_t>& curve) {
    curve_ = curve;
    curve_valid_ = true;
  }
  void clear_curve() { curve_valid_ = false; }

  // absolute mode: cal_ack at the port, the guard window, the record and the curve pass
  void ack_port(int64_t cycle, bool level);
  bool ack_level(int64_t cycle) const;
  bool ack_guard(int64_t cycle) const;
  int64_t ack_known() const { return ack_last_; }
  bool accumulate_absolute(uint64_t record_index, int record_log2, int target, uint16_t seed,
                           int64_t stop_cycle);
  int64_t progress_failure(int64_t request_cycle, uint32_t timeout, uint64_t record_index,
                           int record_log2) const;
  int statistics_absolute();
  int build_absolute();
  void curve_pass();
  int calibrate_absolute(uint64_t record_index, int record_log2, int target, uint16_t seed,
                         bool claim_ok, bool curve_pass_too = true);
  int solve_loaded_absolute();
  int32_t target_level(int k) const { return level_t_[k]; }
  int32_t reference_level(int k) const { return level_r_[k]; }
  int32_t curve(int j) const {
    return curve_valid_ ? curve_[j] : 32 * j - 16;
  }
  bool curve_valid() const { return curve_valid_; }
  int command_curve_clear(bool running);
  uint64_t record_words() const { return record_words_; }
  int64_t last_eligible_cycle() const { return last_eligible_cycle_; }
  const std::vector<int64_t>& eligible_cycles() const { return eligible_cycles_; }
  void forget_before(uint64_t index);
  void abort_build(bool written);

 private:
  struct Armed {
    bool active = false;
    int kind = kArmBuild;
    int lane = 0;
    int previous_state = kSpareFree;
    bool exact = false;
    int policy = 0;
    int64_t arm_cycle = 0;
    uint32_t timeout = 0;
    bool remembered = false;
    bool selected = false;
    bool by_timeout = false;
    uint64_t selected_index = 0;
    int64_t selected_cycle = 0;
  };

  // map and generation that the output takes up at a marked word
  struct MapChange {
    uint64_t index = 0;
    std::array<int, kModelLanes> map{};
    int generation = 0;
    bool by_timeout = false;
  };

  void install(int lane);
  void refuse_build();
  void complete_selected(int64_t cycle);
  void run_command(bool after_selection);
  void select_word(int64_t cycle, uint64_t index, bool boundary);
  int arm(int kind, int lane, int policy, int64_t arm_cycle, uint32_t timeout);

  int lanes_ = kModelLanes;
  int codes_ = kEntries;
  uint32_t bin_max_ = 0xFFFFFFFFu;
  std::array<std::array<uint16_t, kEntries>, kTables> tables_{};
  std::array<int, kModelLanes> map_{};
  int spare_ = kModelLanes;
  int spare_state_ = kSpareFree;
  int spare_lane_ = 0;
  int generation_ = 0;
  std::array<int, kModelLanes> lane_generation_{};
  uint64_t commit_index_ = 0;
  int commits_ = 0;
  bool timeout_alone_ = false;
  Armed armed_;
  bool pulse_since_word_ = false;
  bool command_pending_ = false;
  int command_kind_ = 0;
  int command_lane_ = 0;
  int command_policy_ = 0;
  uint32_t command_timeout_ = 0;
  int64_t command_cycle_ = 0;
  int command_result_ = 0;

  int overrange_mode_ = 0;
  bool overrange_pending_ = false;
  int pending_overrange_mode_ = 0;
  int64_t overrange_cycle_ = 0;
  std::array<uint8_t, kModelLanes> order_{};
  std::array<uint8_t, kModelLanes> pending_order_{};
  bool order_pending_ = false;
  int64_t order_cycle_ = 0;

  std::deque<Word> history_;
  std::deque<uint64_t> queue_;
  std::array<int, kModelLanes> out_map_{};
  int out_map_generation_ = 0;
  std::deque<MapChange> map_changes_;
  std::array<int, kModelLanes> out_slot_{};
  std::array<int, kModelLanes> out_overrange_{};
  int out_generation_ = 0;
  int64_t out_latency_ = 0;
  uint64_t out_index_ = 0;

  Limits limits_;
  std::array<uint32_t, kEntries> hist_t_{};
  std::array<uint32_t, kEntries> hist_r_{};
  Stats stats_;
  std::array<int32_t, kEntries> new_entry_{};
  std::array<int32_t, kEntries> built_{};
  std::vector<int32_t> curve_;
  bool curve_valid_ = false;

  // absolute mode
  void absolute_prepass();
  void absolute_levels(const std::array<uint32_t, kEntries>& hist,
                       std::array<int32_t, kEntries + 1>& level) const;
  std::vector<std::pair<int64_t, bool>> ack_edges_;
  int64_t ack_last_ = -1;
  uint64_t history_base_ = 0;
  uint64_t record_words_ = 0;
  int64_t last_eligible_cycle_ = -1;
  std::vector<int64_t> eligible_cycles_;
  std::array<int32_t, kEntries + 1> level_t_{};
  std::array<int32_t, kEntries + 1> level_r_{};
};

}  // namespace ost
