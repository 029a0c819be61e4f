#include "ost_skew_model.h"

#include <algorithm>

namespace ost_skew {

namespace {

constexpr uint64_t kIndexMask = (uint64_t(1) << kIndexBits) - 1;

int user_words(int bits) { return (bits + 31) / 32; }

bool user_bit(const std::vector<uint32_t>& user, int bit) {
  if (bit < 0 || bit / 32 >= int(user.size())) return false;
  return (user[bit / 32] >> (bit % 32)) & 1;
}

void set_user_field(std::vector<uint32_t>& user, int low, int width, uint32_t value) {
  for (int i = 0; i < width; i++) {
    const int bit = low + i;
    if ((value >> i) & 1) user[bit / 32] |= uint32_t(1) << (bit % 32);
  }
}

}  // namespace

Model::Model(const ModelConfig& config) : config_(config) {
  arith_.slots = config.slots;
  arith_.half_taps = config.half_taps;
  reset();
}

void Model::reset() {
  after_reset_ = true;
  ctrl_adapt_ = false;
  ctrl_bypass_ = false;
  adapting_before_ = false;
  ctrl_policy_ = false;
  boundary_timeout_ = 0;
  block_log2_ = 16;
  loop_gain_ = 0x00020280;
  acq_blocks_ = 64;
  clip_levels_ = 0xFFF0000F;
  ovr_ctrl_ = 0;
  lim_clip_ = 0x0010;
  lim_activity_ = 256;
  lim_locked_ = 0x0500;
  lim_narrow_ = 0x051F0100;
  lim_converged_ = 0x00080100;
  clamp_gain_ = 0x7FFF;
  clamp_delay_ = 0x7FFF;
  clamp_bw_ = 0x7FFF;
  cmd_code_ = kCmdOk;
  last_code_ = Code::None;
  block_count_ = 0;
  update_count_ = 0;
  discard_count_ = 0;
  hold_count_ = 0;
  irq_status_ = 0;
  irq_enable_ = 0;
  irq_raw_ = 0;
  irq_ = false;

  live_ = ParamSet(config_.slots);
  pending_ = ParamSet(config_.slots);
  previous_ = ParamSet(config_.slots);
  generation_ = 0;
  commit_index_ = 0;
  armed_ = false;
  arm_revert_ = false;
  boundary_memory_ = false;
  have_selection_ = false;

  command_due_ = false;
  restart_due_ = false;
  words_.clear();
  word_index_ = 0;
  last_boundary_ = false;

  block_running_ = false;
  update_busy_ = false;
  update_abandoned_ = false;
  update_state_ = UpdateState();
  settings_due_ = false;
  discard_due_ = false;
  primer_hold_ = false;
  stats_window_ = BlockStats();
  stats_due_ = false;
  stats_latch_ = 0;
  index_latch_ = 0;
  access_ = Access();
}

UpdateSettings Model::settings() const {
  UpdateSettings s;
  s.lim_clip = lim_clip_ & 0xFFFF;
  s.lim_activity = lim_activity_;
  s.lim_locked = lim_locked_ & 0xFFFF;
  s.lim_narrow = lim_narrow_ & 0xFFFF;
  s.lim_regular = lim_narrow_ >> 16;
  s.lim_converged = lim_converged_ & 0xFFFF;
  s.conv_blocks = (lim_converged_ >> 16) & 0xFF;
  s.mu_acq = loop_gain_ & 0xFF;
  s.mu_track = (loop_gain_ >> 8) & 0xFF;
  s.mu_bw = (loop_gain_ >> 16) & 0xFF;
  s.acq_blocks = acq_blocks_ & 0xFFFF;
  s.clamp_gain = clamp_gain_ & 0xFFFF;
  s.clamp_delay = clamp_delay_ & 0xFFFF;
  s.clamp_bw = clamp_bw_ & 0xFFFF;
  return s;
}

bool Model::in_fence_after(uint64_t cycle) const {
  return have_selection_ && cycle > last_selection_ && cycle <= last_selection_ + kCommitFence;
}

int64_t Model::cycles_to_result() const {
  if (!update_busy_) return -1;
  return int64_t(update_end_) - int64_t(now_);
}

const Model::Word* Model::word_at(uint64_t cycle) const {
  for (auto it = words_.rbegin(); it != words_.rend(); ++it) {
    if (it->cycle == cycle) return &*it;
    if (it->cycle < cycle) break;
  }
  return nullptr;
}

Model::Word* Model::word_at(uint64_t cycle) {
  return const_cast<Word*>(static_cast<const Model*>(this)->word_at(cycle));
}

int Model::clip_flags(const std::vector<uint16_t>& data, const std::vector<uint32_t>& user) const {
  const uint32_t low = clip_levels_ & 0xFFFF;
  const uint32_t high = clip_levels_ >> 16;
  const bool overrange = (ovr_ctrl_ >> 8) & 1;
  const int position = ovr_ctrl_ & 0xFF;
  int flags = 0;
  for (int s = 0; s < config_.slots; s++) {
    bool flag = data[s] <= low || data[s] >= high;
    if (overrange && position + s < config_.tuser_w && user_bit(user, position + s)) flag = true;
    if (flag) flags |= 1 << s;
  }
  return flags;
}

void Model::finish_word(const Word& word, std::vector<uint16_t>& out, std::vector<int32_t>& d,
                        std::vector<int32_t>& e) const {
  const Word* prev = word_at(word.cycle - 1);
  const Word* next = word_at(word.cycle + 1);
  out.assign(config_.slots, 0);
  d.assign(config_.slots, 0);
  e.assign(config_.slots, 0);
  correct_word(arith_, word.prev_contiguous && prev ? prev->data.data() : nullptr,
               word.data.data(), word.next_contiguous && next ? next->data.data() : nullptr,
               word.prev_contiguous && prev, word.next_contiguous && next, word.params,
               word.bypass, out.data(), d.data(), e.data());
}

uint32_t Model::window_value(const ParamSet& set, uint32_t offset) const {
  const uint32_t kind = offset >> 6;
  const uint32_t slot = (offset & 0x3F) >> 2;
  if (kind >= 3 || slot >= uint32_t(config_.slots)) return 0;
  return uint32_t(int32_t(set.kind(kind)[slot]));
}

uint32_t Model::stats_value(const BlockStats& stats, uint32_t offset) const {
  const bool high = offset & 4;
  const uint32_t entry = offset & ~uint32_t(7);
  int64_t value = 0;
  if (entry < 0x280) {
    const uint32_t group = entry >> 7;
    const uint32_t slot = (entry & 0x7F) >> 3;
    if (slot < uint32_t(config_.slots)) {
      if (group < 3) value = stats.lag[group][slot];
      if (group == 3) value = stats.sum[slot];
      if (group == 4) value = stats.parity[slot];
    }
  } else if (entry < 0x2C0) {
    value = stats.sens[(entry - 0x280) >> 3];
  } else if (entry == 0x2C0) {
    value = int64_t(stats.clip);
  } else if (entry == 0x2C8) {
    value = int64_t(stats.words);
  }
  return uint32_t(high ? uint64_t(value) >> 32 : uint64_t(value));
}

bool Model::mapped_read(uint32_t addr) const {
  if (addr <= kRegGeneration) return true;
  if (addr >= kRegCommitIndexLo && addr <= kRegHoldCount) return true;
  if (addr >= kRegIrqStatus && addr <= kRegIrqRaw) return true;
  if (addr >= kWindowLive && addr < kWindowPrevious + 0x100) return (addr & 0xFF) < 0xC0;
  if (addr >= kWindowStats && addr < kWindowStats + 0x2D0) return true;
  return false;
}

uint32_t Model::read_value(uint32_t addr) const {
  if (!mapped_read(addr)) return 0;
  if (addr >= kWindowStats) return stats_value(stats_window_, addr - kWindowStats);
  if (addr >= kWindowPrevious) return window_value(previous_, addr - kWindowPrevious);
  if (addr >= kWindowPending) return window_value(pending_, addr - kWindowPending);
  if (addr >= kWindowLive) return window_value(live_, addr - kWindowLive);
  switch (addr) {
    case kRegId:
      return kBlockId;
    case kRegCtrl:
      return uint32_t(ctrl_adapt_) | uint32_t(ctrl_bypass_) << 1 | uint32_t(ctrl_policy_) << 8;
    case kRegBoundaryTimeout:
      return boundary_timeout_;
    case kRegBlockLog2:
      return block_log2_;
    case kRegLoopGain:
      return loop_gain_;
    case kRegAcqBlocks:
      return acq_blocks_;
    case kRegClipLevels:
      return clip_levels_;
    case kRegOvrCtrl:
      return ovr_ctrl_;
    case kRegLimClip:
      return lim_clip_;
    case kRegLimActivity:
      return lim_activity_;
    case kRegLimLocked:
      return lim_locked_;
    case kRegLimNarrow:
      return lim_narrow_;
    case kRegLimConverged:
      return lim_converged_;
    case kRegClampGain:
      return clamp_gain_;
    case kRegClampDelay:
      return clamp_delay_;
    case kRegClampBw:
      return clamp_bw_;
    case kRegStatus: {
      uint32_t value = 0;
      value |= uint32_t(ctrl_adapt_ && !ctrl_bypass_);
      value |= uint32_t(armed_) << 1;
      value |= uint32_t(update_busy_) << 2;
      value |= uint32_t(update_state_.converged) << 3;
      value |= uint32_t(update_state_.clamped) << 4;
      value |= uint32_t(update_state_.used_blocks < (acq_blocks_ & 0xFFFF)) << 5;
      value |= uint32_t(last_code_) << 8;
      value |= uint32_t(cmd_code_) << 12;
      return value;
    }
    case kRegGeneration:
      return generation_;
    case kRegCommitIndexLo:
      return uint32_t(commit_index_);
    case kRegCommitIndexHi:
      return uint32_t(commit_index_ >> 32);
    case kRegBlockCount:
      return block_count_;
    case kRegUpdateCount:
      return update_count_;
    case kRegDiscardCount:
      return discard_count_;
    case kRegHoldCount:
      return hold_count_;
    case kRegIrqStatus:
      return irq_status_;
    case kRegIrqEnable:
      return irq_enable_;
    case kRegIrqRaw:
      return irq_raw_;
    default:
      return 0;
  }
}

// value of a read in its first access cycle; a low word latches its high word
uint32_t Model::take_read(uint32_t addr) {
  if (!mapped_read(addr)) return 0;
  if (addr >= kWindowStats) {
    const uint32_t offset = addr - kWindowStats;
    if (offset & 4) return stats_latch_;
    stats_latch_ = stats_value(stats_window_, offset + 4);
    return stats_value(stats_window_, offset);
  }
  if (addr == kRegCommitIndexHi) return index_latch_;
  if (addr == kRegCommitIndexLo) index_latch_ = uint32_t(commit_index_ >> 32);
  return read_value(addr);
}

bool Model::write_refused(uint32_t addr, uint32_t wdata, bool pending_allowed) const {
  if (!mapped_read(addr)) return true;
  if (addr >= kWindowPending && addr < kWindowPrevious) return !pending_allowed;
  if (addr >= kWindowLive) return true;
  switch (addr) {
    case kRegId:
    case kRegStatus:
    case kRegGeneration:
    case kRegCommitIndexLo:
    case kRegCommitIndexHi:
    case kRegBlockCount:
    case kRegUpdateCount:
    case kRegDiscardCount:
    case kRegHoldCount:
    case kRegIrqRaw:
      return true;
    case kRegBlockLog2:
      return wdata < 12 || wdata > 24;
    default:
      return false;
  }
}

void Model::apply_write(uint32_t addr, uint32_t wdata, uint32_t events) {
  (void)events;
  if (addr >= kWindowPending && addr < kWindowPrevious) {
    const uint32_t offset = addr - kWindowPending;
    const uint32_t kind = offset >> 6;
    const uint32_t slot = (offset & 0x3F) >> 2;
    if (kind < 3 && slot < uint32_t(config_.slots)) pending_.kind(kind)[slot] = int16_t(wdata);
    return;
  }
  switch (addr) {
    case kRegCtrl:
      ctrl_adapt_ = wdata & 1;
      ctrl_bypass_ = (wdata >> 1) & 1;
      ctrl_policy_ = (wdata >> 8) & 1;
      if ((wdata >> 2) & 1) restart_due_ = true;
      break;
    case kRegBoundaryTimeout:
      boundary_timeout_ = wdata;
      break;
    case kRegBlockLog2:
      block_log2_ = wdata & 0x1F;
      break;
    case kRegLoopGain:
      loop_gain_ = wdata & 0xFFFFFF;
      break;
    case kRegAcqBlocks:
      acq_blocks_ = wdata & 0xFFFF;
      break;
    case kRegClipLevels:
      clip_levels_ = wdata;
      break;
    case kRegOvrCtrl:
      ovr_ctrl_ = wdata & 0x1FF;
      break;
    case kRegLimClip:
      lim_clip_ = wdata & 0xFFFF;
      break;
    case kRegLimActivity:
      lim_activity_ = wdata;
      break;
    case kRegLimLocked:
      lim_locked_ = wdata & 0xFFFF;
      break;
    case kRegLimNarrow:
      lim_narrow_ = wdata;
      break;
    case kRegLimConverged:
      lim_converged_ = wdata & 0xFFFFFF;
      break;
    case kRegClampGain:
      clamp_gain_ = wdata & 0xFFFF;
      break;
    case kRegClampDelay:
      clamp_delay_ = wdata & 0xFFFF;
      break;
    case kRegClampBw:
      clamp_bw_ = wdata & 0xFFFF;
      break;
    case kRegCmd:
      command_ = wdata;
      command_due_ = true;
      break;
    case kRegIrqStatus:
      irq_status_ &= ~wdata;
      break;
    case kRegIrqEnable:
      irq_enable_ = wdata & 0xFF;
      break;
    default:
      break;
  }
}

void Model::arm(bool revert) {
  armed_ = true;
  arm_cycle_ = now_;
  arm_revert_ = revert;
  arm_boundary_ = ctrl_policy_;
  arm_timeout_ = boundary_timeout_;
}

void Model::record(Code code, uint32_t& events) {
  last_code_ = code;
  block_count_++;
  events |= 1u << kIrqBlockDone;
  if (code == Code::Updated || code == Code::Narrowband) update_count_++;
  if (code == Code::Discarded) discard_count_++;
  if (code == Code::Clipping || code == Code::LowActivity || code == Code::Locked) {
    hold_count_++;
    events |= 1u << kIrqHold;
  }
  ResultRecord entry;
  entry.cycle = now_;
  entry.code = code;
  results_.push_back(entry);
}

void Model::cycle(const PortsIn& in, PortsOut& out) {
  const uint64_t c = now_;
  out = PortsOut();
  out.data.assign(config_.slots, 0);
  out.user.assign(user_words(config_.tuser_w + 1 + 16), 0);
  out.irq = irq_ && in.rst_n;

  // reset: outputs low, every state back to its reset value
  if (!in.rst_n) {
    reset();
    if (in.psel && !in.penable) {
      access_.active = true;
      access_.write = in.pwrite;
      access_.addr = in.paddr & ~uint32_t(3);
      access_.wdata = in.pwdata;
    }
    now_++;
    return;
  }

  // state at the start of the cycle
  const bool armed_start = armed_;
  const bool busy_start = update_busy_;
  const uint32_t generation_start = generation_;
  const bool adapting = ctrl_adapt_ && !ctrl_bypass_;
  const bool irq_next = (irq_status_ & irq_enable_) != 0;
  uint32_t events = 0;

  // output word
  const Word* leaving = c >= uint64_t(kLatency) ? word_at(c - kLatency) : nullptr;
  std::vector<uint16_t> y;
  std::vector<int32_t> d_term;
  std::vector<int32_t> e_term;
  if (leaving) {
    finish_word(*leaving, y, d_term, e_term);
    out.valid = true;
    out.data = y;
    out.word_index = leaving->index;
    for (size_t i = 0; i < leaving->user.size() && i < out.user.size(); i++)
      out.user[i] = leaving->user[i];
    set_user_field(out.user, config_.tuser_w, 1, leaving->marker);
    set_user_field(out.user, config_.tuser_w + 1, 16, leaving->generation);
  }

  // bus phases; a read returns the value held in its first access cycle
  bool access_end = false;
  bool write_ok = false;
  if (in.psel && !in.penable) {
    access_ = Access();
    access_.active = true;
    access_.write = in.pwrite;
    access_.addr = in.paddr & ~uint32_t(3);
    access_.wdata = in.pwdata;
  }
  if (in.psel && in.penable && access_.active) {
    access_.phase++;
    if (access_.phase == 1 && !access_.write) access_.value = take_read(access_.addr);
    if (access_.phase >= 2) {
      out.ready = true;
      access_end = true;
      access_.active = false;
      if (access_.write) {
        const bool pending_allowed =
            !ctrl_adapt_ && !armed_start && !busy_start &&
            !(update_busy_ && !update_abandoned_ && c == update_end_);
        out.slverr = write_refused(access_.addr, access_.wdata, pending_allowed);
        write_ok = !out.slverr;
      } else {
        out.slverr = !mapped_read(access_.addr);
        out.read_done = true;
        out.read_values.push_back(access_.value);
      }
    }
  }

  // a CTRL write that stops adaptation acts in the first cycle that holds the new value
  const bool stop_now = adapting_before_ && !adapting;
  adapting_before_ = adapting;

  // selection of the word presented in the last cycle
  Word* candidate = c > 0 ? word_at(c - 1) : nullptr;
  bool selected = false;
  if (armed_start && candidate) {
    const bool fenced = in_fence_after(c - 1);
    const bool pulse = last_boundary_;
    const bool timeout = arm_timeout_ != 0 && c - 1 >= arm_cycle_ + arm_timeout_;
    bool by_timeout = false;
    if (!fenced) {
      if (!arm_boundary_) {
        selected = true;
      } else if (pulse || boundary_memory_) {
        selected = true;
      } else if (timeout) {
        selected = true;
        by_timeout = true;
      }
    }
    if (fenced && arm_boundary_ && pulse) boundary_memory_ = true;
    if (selected) {
      const ParamSet committed = arm_revert_ ? previous_ : pending_;
      previous_ = live_;
      live_ = committed;
      generation_ = (generation_ + 1) & 0xFFFF;
      commit_index_ = candidate->index;
      armed_ = false;
      boundary_memory_ = false;
      have_selection_ = true;
      last_selection_ = c;
      commit_total_++;
      events |= 1u << kIrqCommit;
      if (by_timeout) events |= 1u << kIrqBoundaryTimeout;
    }
  }
  if (candidate) {
    candidate->params = live_;
    candidate->generation = generation_;
    candidate->marker = selected;
    candidate->assigned = true;
  }

  // command cycle
  const bool restart_now = restart_due_;
  restart_due_ = false;
  bool arming_now = false;
  bool abandon_now = false;
  if (restart_now) {
    armed_ = false;
    boundary_memory_ = false;
    update_state_.used_blocks = 0;
    update_state_.converged_run = 0;
    update_state_.converged = false;
    if (busy_start && !update_abandoned_) abandon_now = true;
  }
  if (command_due_) {
    command_due_ = false;
    const uint32_t bits = command_ & 7;
    const int count = __builtin_popcount(bits);
    int code = -1;
    if (count > 1) {
      code = kCmdMultiple;
    } else if (bits == 1 || bits == 2) {
      if (armed_start) {
        code = kCmdArmed;
      } else {
        arm(bits == 2);
        arming_now = true;
        code = kCmdOk;
        if (busy_start && !update_abandoned_) abandon_now = true;
      }
    } else if (bits == 4) {
      if (armed_start && !selected) {
        armed_ = false;
        boundary_memory_ = false;
        code = kCmdOk;
      } else {
        code = kCmdNotArmed;
      }
    }
    if (code >= 0) {
      cmd_code_ = code;
      if (code != kCmdOk) events |= 1u << kIrqCmdRefused;
    }
  }
  if (stop_now && busy_start && !update_abandoned_) abandon_now = true;
  if (abandon_now) {
    update_abandoned_ = true;
    discard_due_ = true;
    discard_cycle_ = c + 1;
  }

  // settings of the update, in the cycle after the block's last word
  if (settings_due_) {
    settings_due_ = false;
    update_settings_ = settings();
  }

  // block result of a whole block
  if (busy_start && !update_abandoned_ && c == update_end_) {
    UpdateState state = update_state_;
    const UpdateResult result =
        update(arith_, update_stats_, int(update_log2_), live_, update_settings_, state);
    update_state_ = state;
    record(result.code, events);
    if (result.code == Code::Updated || result.code == Code::Narrowband) {
      pending_ = result.next;
      arm(false);
      arming_now = true;
      events |= 1u << kIrqUpdate;
      if (result.clamped_now) events |= 1u << kIrqClamp;
      if (result.converged_rise) events |= 1u << kIrqConverged;
    }
    update_busy_ = false;
  }

  // block on the output words
  const bool primer_held = primer_hold_ && c <= primer_hold_cycle_;
  if (block_running_) {
    const bool cut = !leaving || leaving->bypass || restart_now || !adapting || arming_now;
    if (cut) {
      block_running_ = false;
      if (block_words_ > 0) {
        discard_due_ = true;
        discard_cycle_ = c + 1;
        primer_hold_ = true;
        primer_hold_cycle_ = c + 1;
      }
    } else {
      accumulator_.add(y.data(), d_term.data(), e_term.data(), leaving->clip);
      block_words_++;
      if (block_words_ == block_length_) {
        block_running_ = false;
        update_busy_ = true;
        update_end_ = c + kUpdateLatency;
        update_abandoned_ = false;
        update_stats_ = accumulator_.stats();
        update_log2_ = block_log2_sampled_;
        settings_due_ = true;
        stats_due_ = true;
        stats_due_cycle_ = c + 7;
      }
    }
  } else if (adapting && !armed_start && !arming_now && !busy_start && !restart_now &&
             !primer_held && leaving && !leaving->bypass && leaving->generation == generation_start) {
    block_running_ = true;
    block_words_ = 0;
    block_log2_sampled_ = block_log2_;
    block_length_ = uint64_t(1) << block_log2_;
    accumulator_ = BlockAccumulator();
    accumulator_.prime(arith_, block_log2_, y.data(), d_term.data(), e_term.data());
  }

  // statistics window
  if (stats_due_ && c == stats_due_cycle_) {
    stats_due_ = false;
    stats_window_ = update_stats_;
  }

  // result of a cut block or an abandoned update
  if (discard_due_ && discard_cycle_ == c) {
    discard_due_ = false;
    record(Code::Discarded, events);
    if (update_abandoned_ && update_busy_) update_busy_ = false;
  }

  // input word
  if (in.valid) {
    Word word;
    word.cycle = c;
    word.index = word_index_;
    word_index_ = (word_index_ + 1) & kIndexMask;
    word.data = in.data;
    word.data.resize(config_.slots, 0);
    word.user = in.user;
    word.user.resize(user_words(config_.tuser_w), 0);
    if (config_.tuser_w % 32)
      word.user.back() &= (uint32_t(1) << (config_.tuser_w % 32)) - 1;
    word.bypass = ctrl_bypass_;
    word.clip = clip_flags(word.data, word.user);
    Word* before = word_at(c - 1);
    word.prev_contiguous = !after_reset_ && before != nullptr;
    if (before) before->next_contiguous = true;
    after_reset_ = false;
    word.params = live_;
    word.generation = generation_;
    words_.push_back(word);
  }
  while (!words_.empty() && words_.front().cycle + kLatency + 2 < c) words_.pop_front();

  // boundary pulse memory
  if (in.boundary && !in.valid && armed_) boundary_memory_ = true;
  last_boundary_ = in.boundary;

  // register writes at the end of the access
  if (access_end && access_.write && write_ok) apply_write(access_.addr, access_.wdata, events);

  // events and interrupt
  irq_status_ = (irq_status_ | events) & 0xFF;
  irq_raw_ = events;
  irq_ = irq_next;
  now_++;
}

}  // namespace ost_skew
