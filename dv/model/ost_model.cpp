#include "ost_model.h"

#include <algorithm>
#include <climits>
#include <cmath>

namespace ost {

namespace {

constexpr int64_t kEntryMax = 65535;
constexpr int64_t kWidthMax = (int64_t{1} << 17) - 1;
constexpr uint32_t kFractionMax = (1u << kFractionBits) - 1;

int64_t clamp64(int64_t value, int64_t low, int64_t high) {
  return std::min(std::max(value, low), high);
}

// floor of value / 2 for signed values
int64_t floor_half(int64_t value) { return value >= 0 ? value / 2 : -((-value + 1) / 2); }

}  // namespace

uint16_t lfsr_next(uint16_t state) {
  const uint16_t feedback = ((state >> 15) ^ (state >> 13) ^ (state >> 12) ^ (state >> 10)) & 1u;
  return static_cast<uint16_t>((state << 1) | feedback);
}

bool is_permutation(const std::array<uint8_t, kModelLanes>& order, int lanes) {
  std::array<bool, kModelLanes> seen{};
  for (int slot = 0; slot < lanes; ++slot) {
    const uint8_t lane = order[slot];
    if (lane >= lanes || seen[lane]) return false;
    seen[lane] = true;
  }
  return true;
}

uint32_t match_fraction(uint64_t num, uint64_t reference_bin) {
  if (reference_bin == 0) return kFractionMax;
  const uint64_t quotient = (num << (kFractionBits - 1)) / reference_bin;
  return static_cast<uint32_t>(std::min<uint64_t>(kFractionMax, quotient));
}

int32_t curve_entry(const std::vector<int32_t>& curve, bool curve_valid, int j, uint32_t f,
                    int codes) {
  auto level = [&](int code) -> int64_t {
    return curve_valid ? curve[code] : int64_t{32} * code - 16;
  };
  const int64_t lower = level(j);
  const int64_t upper = j < codes - 1 ? level(j + 1) : lower + 32;
  const int64_t width = clamp64(upper - lower, 0, kWidthMax);
  const int64_t value = lower + ((static_cast<int64_t>(f) * width) >> kFractionBits);
  return static_cast<int32_t>(clamp64(floor_half(value + 1), 0, kEntryMax));
}

std::vector<Register> register_map(int lanes, int code_width, int bin_width) {
  const uint32_t lane_mask = (1u << lanes) - 1;
  const uint32_t span_mask = (2u << code_width) - 1;
  uint32_t order[2] = {0, 0};
  uint32_t order_fields[2] = {0, 0};
  for (int slot = 0; slot < lanes; ++slot) {
    order[slot / 8] |= static_cast<uint32_t>(slot) << (4 * (slot % 8));
    order_fields[slot / 8] |= 0xFu << (4 * (slot % 8));
  }
  std::vector<Register> map = {
      {0x000, kRegisterReadOnly, 0x4F535443, 0xFFFFFFFF, 0},
      {0x004, kRegisterReadOnly,
       static_cast<uint32_t>(lanes | (code_width << 8) | ((lanes + 1) << 16) | (bin_width << 24)),
       0x3FFFFFFF, 0},
      {0x008, kRegisterAction, 0, 0x114, 0x114},
      {0x00C, kRegisterReadWrite, lane_mask, lane_mask, lane_mask},
      {0x010, kRegisterReadWrite, 32, 0x3F, 0x3F},
      {0x014, kRegisterReadWrite, 0xACE1, 0xFFFF, 0xFFFF},
      {0x018, kRegisterReadWrite, order[0], order_fields[0], order_fields[0]},
      {0x01C, kRegisterReadWrite, order[1], order_fields[1], order_fields[1]},
      {0x020, kRegisterReadOnly, order[0], order_fields[0], 0},
      {0x024, kRegisterReadOnly, order[1], order_fields[1], 0},
      {0x028, kRegisterReadWrite, 0, 0x1, 0x1},
      {0x02C, kRegisterReadWrite, 0, 0xFFFFFFFF, 0xFFFFFFFF},
      {0x030, kRegisterReadWrite, 0x01000000, 0xFFFFFFFF, 0xFFFFFFFF},
      {0x040, kRegisterReadWrite, 0x0010, 0xFFFF, 0xFFFF},
      {0x044, kRegisterReadWrite, 1u << (code_width - 4), span_mask, span_mask},
      {0x048, kRegisterReadWrite, 0x0800, 0xFFFF, 0xFFFF},
      {0x04C, kRegisterReadWrite, 1, 0xFFFFFFFF, 0xFFFFFFFF},
      {0x050, kRegisterReadWrite, 0x0080, 0xFFFF, 0xFFFF},
      {0x054, kRegisterReadWrite, 0x0004, 0xFFFF, 0xFFFF},
      {0x058, kRegisterReadWrite, 0x0040, 0xFFFF, 0xFFFF},
      {0x05C, kRegisterReadWrite, 0x0140, 0xFFFF, 0xFFFF},
      {0x060, kRegisterAction, 0, 0, 0},
      {0x064, kRegisterReadOnly, 0, 0x10F, 0},
      {0x070, kRegisterReadOnly, static_cast<uint32_t>(lanes) << 16, 0xFF1F7FFF, 0},
      {0x074, kRegisterReadOnly, 0, 0x3, 0},
      {0x090, kRegisterReadOnly, 0, 0xFFFF, 0},
      {0x0C0, kRegisterReadOnly, 0, 0xFFFFFFFF, 0},
      {0x0C4, kRegisterReadOnly, 0, 0xFFFF, 0},
      {0x0C8, kRegisterReadOnly, 0, 0xFFFFFFFF, 0},
      {0x0CC, kRegisterReadOnly, 0, 0xFFFF, 0},
      {0x0D0, kRegisterReadOnly, 0, 0xFFFFFFFF, 0},
      {0x0D4, kRegisterReadOnly, 0, 0xFFFF, 0},
      {0x0D8, kRegisterReadOnly, 0, 0xFFFFFFFF, 0},
      {0x0DC, kRegisterReadOnly, 0, 0x1, 0},
      {0x0E0, kRegisterReadOnly, 0, 0xFFFFFFFF, 0},
      {0x0E4, kRegisterReadOnly, 0, 0x1, 0},
      {0x0E8, kRegisterReadOnly, 0, 0xFFFFFFFF, 0},
      {0x0EC, kRegisterReadOnly, 0, 0x1, 0},
      {0x0F0, kRegisterClear, 0, 0x3F, 0},
      {0x0F4, kRegisterReadWrite, 0, 0x3F, 0x3F},
      {0x0F8, kRegisterReadOnly, 0, 0x3F, 0},
      {0x100, kRegisterReadWrite, 0, 0x1, 0x1},
      {0x104, kRegisterReadWrite, 0, 0x1F, 0x1F},
  };

  // map and lane generations of the sub-ADCs the build has
  for (int r = 0; r < 4; ++r) {
    Register reg = {static_cast<uint32_t>(0x080 + 4 * r), kRegisterReadOnly, 0, 0, 0};
    for (int j = 0; j < 4; ++j) {
      if (4 * r + j >= lanes) continue;
      reg.reset |= static_cast<uint32_t>(4 * r + j) << (8 * j);
      reg.fields |= 0x1Fu << (8 * j);
    }
    map.push_back(reg);
  }
  for (int r = 0; r < 8; ++r) {
    Register reg = {static_cast<uint32_t>(0x0A0 + 4 * r), kRegisterReadOnly, 0, 0, 0};
    if (2 * r < lanes) reg.fields |= 0xFFFF;
    if (2 * r + 1 < lanes) reg.fields |= 0xFFFF0000;
    map.push_back(reg);
  }
  return map;
}

// TABLE_SEL takes the tables the build has, 0 to LANES
bool register_refused(uint32_t offset, uint32_t value, int lanes) {
  switch (offset) {
    case 0x008: return (value & 0x9) == 0x9;
    case 0x010: return (value & 0x3F) < 10 || (value & 0x3F) > 32;
    case 0x014: return (value & 0xFFFF) == 0;
    case 0x104: return (value & 0x1F) > static_cast<uint32_t>(lanes);
    default: return false;
  }
}

Model::Model() { reset(); }

void Model::configure(int lanes, int code_width) {
  lanes_ = std::clamp(lanes, 2, kModelLanes);
  codes_ = std::clamp(1 << code_width, 4, kEntries);
  reset();
}

void Model::set_bin_width(int bin_width) {
  bin_max_ = bin_width >= 32 ? 0xFFFFFFFFu : (1u << std::max(bin_width, 1)) - 1;
}

void Model::reset() {
  for (auto& table : tables_)
    for (int code = 0; code < kEntries; ++code) table[code] = static_cast<uint16_t>(16 * code);
  for (int lane = 0; lane < lanes_; ++lane) {
    map_[lane] = lane;
    lane_generation_[lane] = 0;
    order_[lane] = static_cast<uint8_t>(lane);
  }
  out_map_ = map_;
  out_map_generation_ = 0;
  map_changes_.clear();
  spare_ = lanes_;
  spare_state_ = kSpareFree;
  spare_lane_ = 0;
  generation_ = 0;
  commit_index_ = 0;
  commits_ = 0;
  timeout_alone_ = false;
  armed_ = Armed();
  pulse_since_word_ = false;
  command_pending_ = false;
  command_result_ = 0;
  overrange_mode_ = 0;
  overrange_pending_ = false;
  order_pending_ = false;
  history_.clear();
  history_base_ = 0;
  ack_edges_.clear();
  ack_last_ = -1;
  queue_.clear();
  limits_ = Limits();
  limits_.min_span = static_cast<uint32_t>(codes_ / 16);
  hist_t_.fill(0);
  hist_r_.fill(0);
  stats_ = Stats();
  curve_valid_ = false;
  curve_.assign(kEntries, 0);
}

int Model::handled_code(int code, bool overrange) const {
  if (overrange_mode_ == 1 && overrange) return (code & (codes_ / 2)) ? codes_ - 1 : 0;
  return code;
}

void Model::schedule_overrange_mode(int mode, int64_t access_cycle) {
  pending_overrange_mode_ = mode;
  overrange_cycle_ = access_cycle;
  overrange_pending_ = true;
}

bool Model::order_apply(const std::array<uint8_t, kModelLanes>& order, int64_t effective_cycle) {
  if (!is_permutation(order, lanes_)) return false;
  pending_order_ = order;
  order_pending_ = true;
  order_cycle_ = effective_cycle;
  return true;
}

void Model::take(int64_t cycle, const std::array<uint16_t, kModelLanes>& raw_code, uint16_t overrange,
                 bool boundary) {
  if (order_pending_ && cycle >= order_cycle_) {
    order_ = pending_order_;
    order_pending_ = false;
  }
  if (overrange_pending_ && cycle >= overrange_cycle_) {
    overrange_mode_ = pending_overrange_mode_;
    overrange_pending_ = false;
  }
  Word word;
  for (int lane = 0; lane < lanes_; ++lane)
    word.code[lane] = static_cast<uint16_t>(handled_code(raw_code[lane], (overrange >> lane) & 1));
  word.overrange = overrange;
  word.order = order_;
  word.cycle = cycle;
  word.boundary = boundary;
  word.pulse_before = pulse_since_word_;
  pulse_since_word_ = false;
  const uint64_t index = word_count();
  history_.push_back(word);
  queue_.push_back(index);

  if (command_pending_ && command_cycle_ == cycle) run_command(false);
  if (command_pending_ && command_cycle_ == cycle) run_command(true);
  select_word(cycle, index, boundary);
  complete_selected(cycle);
}

// commit word selection of a host-armed commit
void Model::select_word(int64_t cycle, uint64_t index, bool boundary) {
  if (!armed_.active || !armed_.exact || armed_.selected || cycle < armed_.arm_cycle) return;
  bool select = true;
  bool by_timeout = false;
  if (armed_.policy == 1) {
    const bool timed_out = armed_.timeout != 0 && cycle >= armed_.arm_cycle + armed_.timeout;
    select = boundary || armed_.remembered || timed_out;
    by_timeout = timed_out && !boundary && !armed_.remembered;
  }
  if (select) {
    armed_.selected = true;
    armed_.by_timeout = by_timeout;
    armed_.selected_index = index;
    armed_.selected_cycle = cycle;
  }
}

// The selection cycle is the one after the word's own, so the commands of that cycle still see the
// commit armed. The map, the spare and the generations change at its end, and the output takes the
// new map up at the marked word.
void Model::complete_selected(int64_t cycle) {
  if (!armed_.active || !armed_.exact || !armed_.selected || cycle <= armed_.selected_cycle) return;
  install(armed_.lane);
  commit_index_ = armed_.selected_index;
  MapChange change;
  change.index = armed_.selected_index;
  change.map = map_;
  change.generation = generation_;
  change.by_timeout = armed_.by_timeout;
  map_changes_.push_back(change);
  armed_ = Armed();
}

void Model::idle_cycle(int64_t cycle, bool boundary) {
  if (command_pending_ && command_cycle_ == cycle) run_command(false);
  if (boundary) pulse_since_word_ = true;
  if (armed_.active && armed_.exact && !armed_.selected && armed_.policy == 1 && boundary &&
      cycle >= armed_.arm_cycle)
    armed_.remembered = true;
  if (command_pending_ && command_cycle_ == cycle) run_command(true);
  complete_selected(cycle);
}

void Model::schedule_command(int kind, int lane, int policy, uint32_t timeout,
                             int64_t command_cycle) {
  command_pending_ = true;
  command_kind_ = kind;
  command_lane_ = lane;
  command_policy_ = policy;
  command_timeout_ = timeout;
  command_cycle_ = command_cycle;
}

// In a word's own cycle, arming and a cancel both come before its selection, and a cancel in the
// selection cycle that follows finds the word already selected.
void Model::run_command(bool after_selection) {
  const bool is_cancel = command_kind_ == kCommandCancel;
  if (is_cancel != after_selection) return;
  command_pending_ = false;
  switch (command_kind_) {
    case kCommandClaim: command_result_ = command_claim(); break;
    case kCommandRelease: command_result_ = command_release(); break;
    case kCommandDiscard: command_result_ = command_discard(); break;
    case kCommandCommit:
      command_result_ =
          command_commit(command_lane_, command_policy_, command_cycle_, command_timeout_);
      break;
    case kCommandRevert:
      command_result_ = command_revert(command_policy_, command_cycle_, command_timeout_);
      break;
    default: command_result_ = command_cancel(); break;
  }
}

int64_t Model::oldest_cycle() const {
  return queue_.empty() ? -1 : word_at(queue_.front()).cycle;
}

int Model::output(int64_t cycle, bool marker) {
  complete_selected(cycle - 1);
  if (queue_.empty()) return kOutputNoWord;
  const uint64_t index = queue_.front();
  queue_.pop_front();
  const Word& word = word_at(index);
  out_latency_ = cycle - word.cycle;
  out_index_ = index;

  int error = kOutputOk;
  const bool expected_here = !map_changes_.empty() && map_changes_.front().index == index;
  if (marker && !expected_here) {
    if (armed_.active && !armed_.exact) {
      if (armed_.policy == 1 && !word.boundary && !word.pulse_before)
        error = kOutputWrongMarkerWord;
      install(armed_.lane);
      commit_index_ = index;
      out_map_ = map_;
      out_map_generation_ = generation_;
      ++commits_;
      timeout_alone_ = false;
      armed_ = Armed();
    } else {
      error = armed_.active || !map_changes_.empty() ? kOutputWrongMarkerWord
                                                     : kOutputUnexpectedMarker;
    }
  } else if (expected_here) {
    if (!marker) error = kOutputMissingMarker;
    out_map_ = map_changes_.front().map;
    out_map_generation_ = map_changes_.front().generation;
    timeout_alone_ = map_changes_.front().by_timeout;
    map_changes_.pop_front();
    ++commits_;
  }

  for (int slot = 0; slot < lanes_; ++slot) {
    const int lane = word.order[slot];
    out_slot_[slot] = tables_[out_map_[lane]][word.code[lane]];
    out_overrange_[slot] = (word.overrange >> lane) & 1;
  }
  out_generation_ = out_map_generation_;
  return error;
}

uint32_t Model::table_word(int table, int word) const {
  return static_cast<uint32_t>(tables_[table][2 * word]) |
         (static_cast<uint32_t>(tables_[table][2 * word + 1]) << 16);
}

void Model::install(int lane) {
  const int retired = map_[lane];
  map_[lane] = spare_;
  spare_ = retired;
  spare_state_ = kSparePrevious;
  spare_lane_ = lane;
  generation_ = (generation_ + 1) & 0xFFFF;
  lane_generation_[lane] = generation_;
}

int Model::arm(int kind, int lane, int policy, int64_t arm_cycle, uint32_t timeout) {
  armed_ = Armed();
  armed_.active = true;
  armed_.kind = kind;
  armed_.lane = lane;
  armed_.previous_state = spare_state_;
  armed_.exact = true;
  armed_.policy = policy;
  armed_.arm_cycle = arm_cycle;
  armed_.timeout = timeout;
  spare_state_ = kSpareArmed;
  if (kind == kArmHost) spare_lane_ = lane;
  return kCommandOk;
}

int Model::command_claim() {
  if (spare_state_ != kSpareFree && spare_state_ != kSparePrevious && spare_state_ != kSpareHost)
    return kCommandNotAllowed;
  spare_state_ = kSpareHost;
  return kCommandOk;
}

int Model::command_release() {
  if (spare_state_ != kSpareHost) return kCommandNotAllowed;
  spare_state_ = kSpareFree;
  return kCommandOk;
}

int Model::command_discard() {
  if (spare_state_ != kSpareReady) return kCommandNotAllowed;
  spare_state_ = kSpareFree;
  return kCommandOk;
}

int Model::command_commit(int lane, int policy, int64_t arm_cycle, uint32_t timeout) {
  if (armed_.active || lane < 0 || lane >= lanes_) return kCommandNotAllowed;
  const bool from_host = spare_state_ == kSpareHost;
  const bool from_ready = spare_state_ == kSpareReady && spare_lane_ == lane;
  if (!from_host && !from_ready) return kCommandNotAllowed;
  return arm(kArmHost, lane, policy, arm_cycle, timeout);
}

int Model::command_revert(int policy, int64_t arm_cycle, uint32_t timeout) {
  if (armed_.active || spare_state_ != kSparePrevious) return kCommandNotAllowed;
  return arm(kArmRevert, spare_lane_, policy, arm_cycle, timeout);
}

// a build commit is armed without a known arming cycle, so the caller makes sure it cannot be
// selected before the cancel
int Model::command_cancel() {
  if (!armed_.active || armed_.selected) return kCommandNotAllowed;
  spare_state_ = armed_.previous_state;
  armed_ = Armed();
  return kCommandOk;
}

bool Model::host_write(int table, int word, uint32_t data) {
  if (table != spare_) return false;
  if (spare_state_ != kSpareFree && spare_state_ != kSparePrevious && spare_state_ != kSpareHost)
    return false;
  spare_state_ = kSpareHost;
  tables_[table][2 * word] = static_cast<uint16_t>(data & 0xFFFF);
  tables_[table][2 * word + 1] = static_cast<uint16_t>(data >> 16);
  return true;
}

void Model::set_hist(int select, int bin, uint32_t count) {
  (select ? hist_r_ : hist_t_)[bin] = count;
}

bool Model::accumulate(uint64_t record_index, int record_log2, int target, uint16_t seed) {
  const uint64_t words = uint64_t{1} << record_log2;
  if (record_index < history_base_ || record_index + words > word_count()) return false;
  hist_t_.fill(0);
  hist_r_.fill(0);
  stats_ = Stats();
  uint16_t state = seed;
  for (uint64_t n = 0; n < words; ++n) {
    const Word& word = word_at(record_index + n);
    const int reference = state & (lanes_ - 1);
    const int target_code = word.code[target];
    const int reference_code = word.code[reference];
    ++stats_.eligible;
    if (hist_t_[target_code] != bin_max_ && hist_r_[reference_code] != bin_max_) {
      ++hist_t_[target_code];
      ++hist_r_[reference_code];
      ++stats_.accepted;
      if ((word.overrange >> target) & 1) ++stats_.overrange;
    }
    state = lfsr_next(state);
  }
  return true;
}

int Model::statistics(bool absolute) {
  Stats& s = stats_;
  const uint64_t total = s.accepted;
  uint64_t cumulative_t = 0;
  uint64_t cumulative_r = 0;
  s.dist = 0;
  s.first_t = s.last_t = s.first_r = s.last_r = -1;
  for (int k = 0; k < codes_; ++k) {
    if (hist_t_[k]) {
      if (s.first_t < 0) s.first_t = k;
      s.last_t = k;
    }
    if (hist_r_[k]) {
      if (s.first_r < 0) s.first_r = k;
      s.last_r = k;
    }
    cumulative_t += hist_t_[k];
    cumulative_r += hist_r_[k];
    const uint64_t gap =
        cumulative_t > cumulative_r ? cumulative_t - cumulative_r : cumulative_r - cumulative_t;
    s.dist = std::max(s.dist, gap);
  }
  s.width_r = s.first_r < 0 ? 0 : s.last_r - s.first_r + 1;

  // span without the tails of t counts at each end
  s.tail = std::max<uint64_t>(1, (total * limits_.tail) >> 16);
  s.k_lo = codes_;
  s.k_hi = -1;
  uint64_t below = 0;
  for (int k = 0; k < codes_; ++k) {
    if (below >= s.tail) {
      s.k_lo = k;
      break;
    }
    below += hist_t_[k];
  }
  uint64_t through = 0;
  for (int k = 0; k < codes_; ++k) {
    through += hist_t_[k];
    if (total >= through && total - through >= s.tail) s.k_hi = k;
  }
  s.zero_in_span = false;
  s.low_in_span = false;
  if (s.first_t >= 0 && s.k_lo <= s.k_hi) {
    for (int k = s.k_lo; k <= s.k_hi; ++k) {
      if (hist_t_[k] == 0) s.zero_in_span = true;
      if (hist_t_[k] < limits_.min_bin) s.low_in_span = true;
    }
  }

  if (absolute) absolute_prepass();
  if ((s.overrange << 16) > uint64_t{limits_.clip} * total) return kResultClipping;
  if (absolute && total > 0 && s.d <= (int64_t{1} << kFractionBits)) return kResultClipping;
  if (s.width_r < static_cast<int>(limits_.min_span) || s.first_t < 0 || s.k_lo > s.k_hi)
    return kResultAmplitudeLow;
  if (absolute && s.end_short) return kResultAmplitudeLow;
  if ((s.dist << 16) > uint64_t{limits_.dist} * total) return kResultToneLocked;
  if (s.zero_in_span) return kResultMissingCode;
  if (s.low_in_span) return kResultLowBinCount;
  return kResultOk;
}

int Model::build(int target) {
  const Stats& s = stats_;

  // matching with two pointers over the cumulative counts
  std::array<uint64_t, kEntries> cumulative_t{};
  std::array<uint64_t, kEntries> cumulative_r{};
  uint64_t sum_t = 0;
  uint64_t sum_r = 0;
  for (int k = 0; k < codes_; ++k) {
    sum_t += hist_t_[k];
    sum_r += hist_r_[k];
    cumulative_t[k] = sum_t;
    cumulative_r[k] = sum_r;
  }
  new_entry_.fill(0);
  int j = 0;
  for (int k = s.k_lo; k <= s.k_hi; ++k) {
    const uint64_t below_t = k > 0 ? cumulative_t[k - 1] : 0;
    const uint64_t centre = 2 * below_t + hist_t_[k];
    while (j < codes_ - 1 && 2 * cumulative_r[j] <= centre) ++j;
    const uint64_t below_r = j > 0 ? cumulative_r[j - 1] : 0;
    const uint64_t num = centre - 2 * below_r;
    const uint32_t f = match_fraction(num, hist_r_[j]);
    new_entry_[k] = curve_entry(curve_, curve_valid_, j, f, codes_);
  }

  // carried-over entries
  const auto& current = tables_[map_[target]];
  std::array<int64_t, kEntries> carried{};
  const int64_t shift_lo = int64_t{new_entry_[s.k_lo]} - current[s.k_lo];
  const int64_t shift_hi = int64_t{new_entry_[s.k_hi]} - current[s.k_hi];
  for (int k = 0; k < codes_; ++k) {
    if (k < s.k_lo)
      carried[k] = clamp64(current[k] + shift_lo, 0, kEntryMax);
    else if (k > s.k_hi)
      carried[k] = clamp64(current[k] + shift_hi, 0, kEntryMax);
    else
      carried[k] = new_entry_[k];
  }

  // monotonic clamp and final checks
  bool non_monotonic = false;
  built_[0] = static_cast<int32_t>(carried[0]);
  for (int k = 1; k < codes_; ++k) {
    if (carried[k] >= built_[k - 1]) {
      built_[k] = static_cast<int32_t>(carried[k]);
    } else if (built_[k - 1] - carried[k] <= limits_.clamp) {
      built_[k] = built_[k - 1];
    } else {
      non_monotonic = true;
      built_[k] = static_cast<int32_t>(carried[k]);
    }
  }
  if (non_monotonic) return kResultNonMonotonic;
  for (int k = s.k_lo; k <= s.k_hi; ++k) {
    const int64_t error = int64_t{built_[k]} - 16 * k;
    if (error > limits_.inl || -error > limits_.inl) return kResultInlLimit;
  }
  return kResultOk;
}

int Model::calibrate(uint64_t record_index, int record_log2, int target, uint16_t seed,
                     bool claim_ok) {
  if (!accumulate(record_index, record_log2, target, seed)) return -1;
  int result = statistics();
  if (result != kResultOk) return result;
  if (!claim_ok) return kResultSpareBusy;

  result = build(target);
  if (result != kResultOk) refuse_build();
  return result;
}

// histograms loaded from elsewhere, then the statistics pass and the build
int Model::solve_loaded(int target) {
  int result = statistics();
  if (result != kResultOk) return result;
  result = build(target);
  if (result != kResultOk) refuse_build();
  return result;
}

// The build writes every word into the spare before it decides, so a refused build leaves its
// entries in the spare, which becomes FREE.
void Model::refuse_build() {
  for (int code = 0; code < codes_; ++code)
    tables_[spare_][code] = static_cast<uint16_t>(built_[code]);
  spare_state_ = kSpareFree;
}

// An armed commit whose word is not selected is disarmed, and the spare is classified by its
// content: a build result, armed by the scheduler or by a host commit from READY, becomes FREE.
void Model::calibration_reset() {
  if (armed_.active && armed_.selected) return;
  if (armed_.active) {
    const bool build_result = armed_.kind == kArmBuild || armed_.previous_state == kSpareReady;
    spare_state_ = build_result ? kSpareFree : armed_.previous_state;
    armed_ = Armed();
  } else if (spare_state_ == kSpareReady || spare_state_ == kSpareBuild) {
    spare_state_ = kSpareFree;
  }
}

void Model::arm_build(int target, int policy) {
  for (int code = 0; code < codes_; ++code)
    tables_[spare_][code] = static_cast<uint16_t>(built_[code]);
  armed_ = Armed();
  armed_.active = true;
  armed_.kind = kArmBuild;
  armed_.lane = target;
  armed_.previous_state = kSpareReady;
  armed_.policy = policy;
  spare_state_ = kSpareArmed;
  spare_lane_ = target;
}

}  // namespace ost

namespace ost {

namespace {

// floor of value / 2^shift for signed values
int64_t floor_shift(int64_t value, int shift) {
  const int64_t unit = int64_t{1} << shift;
  return value >= 0 ? value >> shift : -((-value + unit - 1) >> shift);
}

constexpr int kQuarter = 1024;
constexpr int kCosineStep = 9;

const std::array<uint32_t, kQuarter + 1>& cosine_table() {
  static const std::array<uint32_t, kQuarter + 1> table = [] {
    std::array<uint32_t, kQuarter + 1> q{};
    const long double pi = 3.14159265358979323846264338327950288L;
    for (int i = 0; i < kQuarter; ++i)
      q[i] = static_cast<uint32_t>(
          std::floor(std::ldexp(std::cos(pi * i / 2048.0L), kFractionBits) + 0.5L));
    q[kQuarter] = 0;
    return q;
  }();
  return table;
}

}  // namespace

uint32_t cosine_entry(int i) { return cosine_table()[i]; }

// a cumulative count above N, which only histograms with disagreeing sums give, takes q = 2^20
uint32_t phase_quotient(uint64_t below, uint64_t total) {
  if (total == 0) return 0;
  if (below >= total) return 1u << kFractionBits;
  return static_cast<uint32_t>((below << kFractionBits) / total);
}

int32_t unit_level(uint32_t q) {
  const uint32_t half = 1u << (kFractionBits - 1);
  const bool upper = q >= half;
  const uint32_t p = upper ? (1u << kFractionBits) - q : q;
  const int i = static_cast<int>(p >> kCosineStep);
  const uint32_t r = p & ((1u << kCosineStep) - 1);
  int64_t c = 0;
  if (i < kQuarter) {
    const int64_t step = int64_t{cosine_entry(i)} - cosine_entry(i + 1);
    c = cosine_entry(i) - ((step * r) >> kCosineStep);
  }
  return static_cast<int32_t>(upper ? c : -c);
}

uint32_t endpoint_gain(int64_t d) {
  if (d <= 0) return 0;
  return static_cast<uint32_t>((int64_t{1} << 40) / d);
}

// the factor is half the ideal distance of the endpoints, 2047 in production
int32_t level_fraction(int64_t v, uint32_t gain) {
  constexpr int64_t half_span = kEntries / 2 - 1;
  return static_cast<int32_t>(floor_shift(half_span * v * static_cast<int64_t>(gain), 29));
}

int32_t absolute_entry(int32_t lower, int32_t upper) {
  const int64_t sum = int64_t{lower} + upper + 1088;
  return static_cast<int32_t>(clamp64(floor_shift(sum, 7), 0, kEntryMax));
}

int32_t curve_level(int32_t level) {
  return static_cast<int32_t>(floor_shift(int64_t{level} + 16, 5) + 16);
}

void Model::ack_port(int64_t cycle, bool level) {
  if (ack_edges_.empty() || ack_edges_.back().second != level) ack_edges_.emplace_back(cycle, level);
  ack_last_ = cycle;
}

bool Model::ack_level(int64_t cycle) const {
  auto after = std::upper_bound(
      ack_edges_.begin(), ack_edges_.end(), cycle,
      [](int64_t value, const std::pair<int64_t, bool>& edge) { return value < edge.first; });
  if (after == ack_edges_.begin()) return false;
  return std::prev(after)->second;
}

// high at the port in every cycle from c-16 to c+16
bool Model::ack_guard(int64_t cycle) const {
  const int64_t first = cycle - kGuardCycles;
  if (!ack_level(first)) return false;
  auto after = std::upper_bound(
      ack_edges_.begin(), ack_edges_.end(), first,
      [](int64_t value, const std::pair<int64_t, bool>& edge) { return value < edge.first; });
  return after == ack_edges_.end() || after->first > cycle + kGuardCycles;
}

// Words from RECORD_INDEX on, the LFSR stepping on every valid word and only eligible words
// counted, until 2^L are eligible or a word would reach the histograms in stop_cycle or later.
bool Model::accumulate_absolute(uint64_t record_index, int record_log2, int target, uint16_t seed,
                                int64_t stop_cycle) {
  const uint64_t words = uint64_t{1} << record_log2;
  if (record_index < history_base_) return false;
  hist_t_.fill(0);
  hist_r_.fill(0);
  stats_ = Stats();
  eligible_cycles_.clear();
  last_eligible_cycle_ = -1;
  uint16_t state = seed;
  uint64_t index = record_index;
  while (stats_.eligible < words) {
    if (index >= word_count()) return false;
    const Word& word = word_at(index);
    if (word.cycle + kHistogramDelay >= stop_cycle) break;
    if (word.cycle + kGuardCycles > ack_last_) return false;
    if (ack_guard(word.cycle)) {
      const int reference = state & (kModelLanes - 1);
      const int target_code = word.code[target];
      const int reference_code = word.code[reference];
      ++stats_.eligible;
      last_eligible_cycle_ = word.cycle;
      if (eligible_cycles_.size() < (size_t{1} << 22)) eligible_cycles_.push_back(word.cycle);
      if (hist_t_[target_code] != bin_max_ && hist_r_[reference_code] != bin_max_) {
        ++hist_t_[target_code];
        ++hist_r_[reference_code];
        ++stats_.accepted;
        if ((word.overrange >> target) & 1) ++stats_.overrange;
      }
    }
    state = lfsr_next(state);
    ++index;
  }
  record_words_ = index - record_index;
  return true;
}

// The progress timer restarts at the request and at every eligible word's arrival in the
// histograms. Gives the failing cycle, -1 when the record fills first, -2 when the words taken so
// far cannot tell.
int64_t Model::progress_failure(int64_t request_cycle, uint32_t timeout, uint64_t record_index,
                                int record_log2) const {
  if (timeout == 0) return -1;
  const uint64_t words = uint64_t{1} << record_log2;
  int64_t start = request_cycle;
  uint64_t eligible = 0;
  for (uint64_t index = record_index; index < word_count(); ++index) {
    const Word& word = word_at(index);
    if (word.cycle + kGuardCycles > ack_last_) break;
    if (word.cycle + kHistogramDelay >= start + timeout) return start + timeout;
    if (!ack_guard(word.cycle)) continue;
    start = word.cycle + kHistogramDelay;
    if (++eligible == words) return -1;
  }
  const int64_t horizon = std::min(ack_last_ - kGuardCycles,
                                   word_count() > 0 ? word_at(word_count() - 1).cycle : -1);
  return horizon + kHistogramDelay >= start + timeout ? start + timeout : -2;
}

void Model::absolute_prepass() {
  Stats& s = stats_;
  const uint64_t total = s.accepted;
  uint64_t below_last = 0;
  for (int k = 0; k < kEntries - 1; ++k) below_last += hist_r_[k];
  s.u1 = unit_level(phase_quotient(hist_r_[0], total));
  s.u2 = unit_level(phase_quotient(below_last, total));
  s.d = s.u2 - s.u1;
  s.gain = s.d > (int64_t{1} << kFractionBits) ? endpoint_gain(s.d) : 0;
  s.end_short = false;
  for (uint32_t bin : {hist_t_[0], hist_t_[kEntries - 1], hist_r_[0], hist_r_[kEntries - 1]})
    if ((uint64_t{bin} << 16) < uint64_t{limits_.end} * total) s.end_short = true;
}

// Lf(0) to Lf(4096) of one histogram, on the reference's endpoints and gain
void Model::absolute_levels(const std::array<uint32_t, kEntries>& hist,
                            std::array<int32_t, kEntries + 1>& level) const {
  const uint64_t total = stats_.accepted;
  uint64_t below = 0;
  for (int k = 1; k < kEntries; ++k) {
    below += hist[k - 1];
    const int64_t v = unit_level(phase_quotient(below, total)) - stats_.u1;
    level[k] = level_fraction(v, stats_.gain);
  }
  level[0] = level[1] - 1024;
  level[kEntries] = level[kEntries - 1] + 1024;
}

int Model::statistics_absolute() { return statistics(true); }

int Model::build_absolute() {
  absolute_levels(hist_t_, level_t_);
  for (int k = 0; k < kEntries; ++k) new_entry_[k] = absolute_entry(level_t_[k], level_t_[k + 1]);

  // monotonic clamp and final checks, as in relative mode
  bool non_monotonic = false;
  built_[0] = new_entry_[0];
  for (int k = 1; k < kEntries; ++k) {
    if (new_entry_[k] >= built_[k - 1]) {
      built_[k] = new_entry_[k];
    } else if (built_[k - 1] - new_entry_[k] <= static_cast<int32_t>(limits_.clamp)) {
      built_[k] = built_[k - 1];
    } else {
      non_monotonic = true;
      built_[k] = new_entry_[k];
    }
  }
  if (non_monotonic) return kResultNonMonotonic;
  for (int k = stats_.k_lo; k <= stats_.k_hi; ++k) {
    const int64_t error = int64_t{built_[k]} - 16 * k;
    if (error > limits_.inl || -error > limits_.inl) return kResultInlLimit;
  }
  return kResultOk;
}

void Model::curve_pass() {
  absolute_levels(hist_r_, level_r_);
  curve_.assign(kEntries, 0);
  curve_[0] = -16;
  for (int j = 1; j < kEntries; ++j) curve_[j] = curve_level(level_r_[j]);
  curve_valid_ = true;
}

int Model::calibrate_absolute(uint64_t record_index, int record_log2, int target, uint16_t seed,
                              bool claim_ok, bool curve_pass_too) {
  if (!accumulate_absolute(record_index, record_log2, target, seed, INT64_MAX)) return -1;
  int result = statistics(true);
  if (result != kResultOk) return result;
  if (!claim_ok) return kResultSpareBusy;
  result = build_absolute();
  if (result != kResultOk)
    refuse_build();
  else if (curve_pass_too)
    curve_pass();
  return result;
}

int Model::solve_loaded_absolute() {
  int result = statistics(true);
  if (result != kResultOk) return result;
  result = build_absolute();
  if (result != kResultOk)
    refuse_build();
  else
    curve_pass();
  return result;
}

int Model::command_curve_clear(bool running) {
  if (running) return kCommandNotAllowed;
  curve_valid_ = false;
  return kCommandOk;
}

// A calibration reset after the claim frees the spare. Its content is the build's only when every
// word was written.
void Model::abort_build(bool written) {
  if (written) {
    refuse_build();
    return;
  }
  spare_state_ = kSpareFree;
}

// Words before index are no longer needed once every one of them has left the output queue.
void Model::forget_before(uint64_t index) {
  if (!queue_.empty()) index = std::min(index, queue_.front());
  index = std::min(index, word_count());
  while (history_base_ < index) {
    history_.pop_front();
    ++history_base_;
  }
}

}  // namespace ost
