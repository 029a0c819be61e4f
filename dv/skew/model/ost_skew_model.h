#pragma once

#include <cstdint>
#include <deque>
#include <vector>

#include "ost_skew_arith.h"

namespace ost_skew {

constexpr int kLatency = 12;
constexpr int kCommitFence = 8;
constexpr int kUpdateLatency = 4096;
constexpr int kIndexBits = 48;
constexpr uint32_t kBlockId = 0x4F534B57;

enum Register : uint32_t {
  kRegId = 0x000,
  kRegCtrl = 0x004,
  kRegBoundaryTimeout = 0x008,
  kRegBlockLog2 = 0x00C,
  kRegLoopGain = 0x010,
  kRegAcqBlocks = 0x014,
  kRegClipLevels = 0x018,
  kRegOvrCtrl = 0x01C,
  kRegLimClip = 0x020,
  kRegLimActivity = 0x024,
  kRegLimLocked = 0x028,
  kRegLimNarrow = 0x02C,
  kRegLimConverged = 0x030,
  kRegClampGain = 0x034,
  kRegClampDelay = 0x038,
  kRegClampBw = 0x03C,
  kRegCmd = 0x040,
  kRegStatus = 0x044,
  kRegGeneration = 0x048,
  kRegCommitIndexLo = 0x050,
  kRegCommitIndexHi = 0x054,
  kRegBlockCount = 0x058,
  kRegUpdateCount = 0x05C,
  kRegDiscardCount = 0x060,
  kRegHoldCount = 0x064,
  kRegIrqStatus = 0x070,
  kRegIrqEnable = 0x074,
  kRegIrqRaw = 0x078,
  kWindowLive = 0x400,
  kWindowPending = 0x500,
  kWindowPrevious = 0x600,
  kWindowStats = 0x800,
};

enum IrqBit : int {
  kIrqBlockDone = 0,
  kIrqUpdate = 1,
  kIrqCommit = 2,
  kIrqBoundaryTimeout = 3,
  kIrqCmdRefused = 4,
  kIrqHold = 5,
  kIrqConverged = 6,
  kIrqClamp = 7,
};

enum CmdCode : int { kCmdOk = 0, kCmdArmed = 1, kCmdNotArmed = 2, kCmdMultiple = 3 };

struct ModelConfig {
  int slots = 16;
  int half_taps = 8;
  int tuser_w = 33;
};

// values of the inputs during one cycle
struct PortsIn {
  bool rst_n = false;
  bool valid = false;
  std::vector<uint16_t> data;
  std::vector<uint32_t> user;
  bool boundary = false;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
};

// expected outputs during the same cycle
struct PortsOut {
  bool valid = false;
  std::vector<uint16_t> data;
  std::vector<uint32_t> user;
  bool ready = false;
  bool slverr = false;
  // a read ends in this cycle with this value
  bool read_done = false;
  std::vector<uint32_t> read_values;
  bool irq = false;
  // index of the input word that leaves in this cycle
  uint64_t word_index = 0;
};

// one block result as recorded
struct ResultRecord {
  uint64_t cycle = 0;
  Code code = Code::None;
};

class Model {
 public:
  explicit Model(const ModelConfig& config);

  // One clock cycle: out gets the outputs during it, and the state moves to its end.
  void cycle(const PortsIn& in, PortsOut& out);

  // state for tests, as of the end of the last cycle
  uint64_t now() const { return now_; }
  bool armed() const { return armed_; }
  bool update_busy() const { return update_busy_; }
  bool block_running() const { return block_running_; }
  uint32_t generation() const { return generation_; }
  uint64_t commits() const { return commit_total_; }
  uint32_t reg(uint32_t addr) const { return read_value(addr); }
  bool in_fence_after(uint64_t cycle) const;
  int64_t cycles_to_result() const;
  const std::vector<ResultRecord>& results() const { return results_; }
  const ParamSet& live() const { return live_; }
  const ParamSet& pending() const { return pending_; }
  const ParamSet& previous() const { return previous_; }

 private:
  struct Word {
    uint64_t cycle = 0;
    uint64_t index = 0;
    std::vector<uint16_t> data;
    std::vector<uint32_t> user;
    bool bypass = false;
    int clip = 0;
    bool prev_contiguous = false;
    bool next_contiguous = false;
    bool assigned = false;
    ParamSet params;
    uint32_t generation = 0;
    bool marker = false;
  };

  struct Access {
    bool active = false;
    int phase = 0;
    bool write = false;
    uint32_t addr = 0;
    uint32_t wdata = 0;
    uint32_t value = 0;
  };

  void reset();
  uint32_t read_value(uint32_t addr) const;
  uint32_t take_read(uint32_t addr);
  bool mapped_read(uint32_t addr) const;
  bool write_refused(uint32_t addr, uint32_t wdata, bool pending_allowed) const;
  void apply_write(uint32_t addr, uint32_t wdata, uint32_t events);
  uint32_t window_value(const ParamSet& set, uint32_t offset) const;
  uint32_t stats_value(const BlockStats& stats, uint32_t offset) const;
  const Word* word_at(uint64_t cycle) const;
  Word* word_at(uint64_t cycle);
  void finish_word(const Word& word, std::vector<uint16_t>& out, std::vector<int32_t>& d,
                   std::vector<int32_t>& e) const;
  int clip_flags(const std::vector<uint16_t>& data, const std::vector<uint32_t>& user) const;
  void arm(bool revert);
  void record(Code code, uint32_t& events);
  UpdateSettings settings() const;

  ModelConfig config_;
  Config arith_;
  uint64_t now_ = 0;
  bool after_reset_ = true;

  // registers
  bool ctrl_adapt_ = false;
  bool adapting_before_ = false;
  bool ctrl_bypass_ = false;
  bool ctrl_policy_ = false;
  uint32_t boundary_timeout_ = 0;
  uint32_t block_log2_ = 16;
  uint32_t loop_gain_ = 0x2080;
  uint32_t acq_blocks_ = 64;
  uint32_t clip_levels_ = 0xFFEF0010;
  uint32_t ovr_ctrl_ = 0;
  uint32_t lim_clip_ = 0x0010;
  uint32_t lim_activity_ = 256;
  uint32_t lim_locked_ = 0x0400;
  uint32_t lim_narrow_ = 0x1000;
  uint32_t lim_converged_ = 0x00080010;
  uint32_t clamp_gain_ = 0x7FFF;
  uint32_t clamp_delay_ = 0x7FFF;
  uint32_t clamp_bw_ = 0x7FFF;
  int cmd_code_ = 0;
  Code last_code_ = Code::None;
  uint32_t block_count_ = 0;
  uint32_t update_count_ = 0;
  uint32_t discard_count_ = 0;
  uint32_t hold_count_ = 0;
  uint32_t irq_status_ = 0;
  uint32_t irq_enable_ = 0;
  uint32_t irq_raw_ = 0;
  bool irq_ = false;

  // sets and commits
  ParamSet live_;
  ParamSet pending_;
  ParamSet previous_;
  uint32_t generation_ = 0;
  uint64_t commit_index_ = 0;
  uint64_t commit_total_ = 0;
  bool armed_ = false;
  uint64_t arm_cycle_ = 0;
  bool arm_revert_ = false;
  bool arm_boundary_ = false;
  uint32_t arm_timeout_ = 0;
  bool boundary_memory_ = false;
  bool have_selection_ = false;
  uint64_t last_selection_ = 0;

  // commands due in the next cycle
  uint32_t command_ = 0;
  bool command_due_ = false;
  bool restart_due_ = false;

  // words in flight
  std::deque<Word> words_;
  uint64_t word_index_ = 0;
  bool last_boundary_ = false;

  // block and update
  bool block_running_ = false;
  uint64_t block_words_ = 0;
  uint64_t block_length_ = 0;
  uint32_t block_log2_sampled_ = 16;
  BlockAccumulator accumulator_;
  bool update_busy_ = false;
  uint64_t update_end_ = 0;
  bool update_abandoned_ = false;
  BlockStats update_stats_;
  uint32_t update_log2_ = 16;
  UpdateState update_state_;
  bool settings_due_ = false;
  UpdateSettings update_settings_;
  bool discard_due_ = false;
  uint64_t discard_cycle_ = 0;
  bool primer_hold_ = false;
  uint64_t primer_hold_cycle_ = 0;

  // statistics window and the high words latched by reads of low words
  BlockStats stats_window_;
  bool stats_due_ = false;
  uint64_t stats_due_cycle_ = 0;
  uint32_t stats_latch_ = 0;
  uint32_t index_latch_ = 0;

  Access access_;
  std::vector<ResultRecord> results_;
};

}  // namespace ost_skew
