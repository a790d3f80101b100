#pragma once

#include "harness.h"

struct Stats {
  uint64_t cycles = 0;
  uint64_t committed = 0;
  uint64_t uops = 0;
  uint64_t taken_branches = 0;
  uint64_t taken_bubbles = 0;
  uint64_t mispredicts = 0;
  uint64_t redirects = 0;
  uint64_t latency_count = 0, latency_sum = 0, latency_min = ~0ull, latency_max = 0;
  uint64_t bubble_cycles = 0;
  uint64_t interrupts = 0, debug_halts = 0, exceptions = 0;
  uint64_t fault_uops = 0;
  uint64_t fetch_fault_uops = 0;
  uint64_t redirect_pairs = 0;
  uint64_t fused = 0;
  std::vector<uint8_t> uops_at;
  std::vector<uint64_t> mispredict_cycles, ready_low_cycles, reset_cycles;
};

class Backend {
 public:
  Backend(const Options &options, const std::vector<LogEntry> &log, const std::vector<LogEntry> &boot,
          Memory &memory, std::mt19937 &rng, Stats &stats);
  void reset();
  void drive(Ports &ports, uint64_t cycle);
  void observe(const Ports &ports, uint64_t cycle);
  bool failed() const { return !error_.empty(); }
  const std::string &error() const { return error_; }
  bool done() const { return committed_log_ == log_.size(); }
  uint64_t last_commit_cycle() const { return last_commit_cycle_; }
  size_t next_log() const { return next_log_; }
  void drive_csrs(Ports &ports) const;
  // the mispredict sent after the commit of its named micro-op, for --late-mispredict
  bool late_sent(uint64_t &cycle, uint64_t &commit_cycle, unsigned &ftq_idx) const {
    cycle = late_cycle_;
    commit_cycle = late_commit_cycle_;
    ftq_idx = late_idx_;
    return late_sent_;
  }

 private:
  enum Action { ACT_NONE, ACT_EXCEPTION, ACT_FENCE_I, ACT_SFENCE, ACT_CONTEXT };

  struct Delivered {
    RefUop uop;
    unsigned ftq_idx, offset;
    bool last, pred_taken;
    uint64_t pred_target;
    size_t log_index;
    unsigned count;
    uint64_t deliver_cycle, commit_cycle;
    uint64_t bubbles_at_delivery;
    Action action;
    bool resolved;
    bool named;
  };

  struct Pending {
    bool valid = false;
    uint64_t cycle = 0;
    Delivered named{};
  };

  void fail(uint64_t cycle, const std::string &reason);
  void send(Ports &ports, uint64_t cycle, unsigned cause, const Delivered &named, uint64_t target);
  void commit_effects(const LogEntry &entry);
  uint64_t pmpaddr_written(const LogEntry &entry, unsigned index, const uint64_t *xregs) const;
  uint64_t next_pc(size_t index) const;
  void check_uop(const Ports &ports, unsigned slot, uint64_t cycle);
  void wrong_path(const Ports &ports, unsigned slot, uint64_t cycle);
  static uint64_t uop_length(const Delivered &uop);
  static uint64_t predicted_next(const Delivered &uop);
  static bool in_flow(const Delivered &uop, uint64_t next);
  std::string program_name() const;
  void stream_error(const Ports &ports, unsigned slot, uint64_t cycle, const Delivered &previous,
                    uint64_t spike_next);

  const Options &options_;
  const std::vector<LogEntry> &log_;
  const std::vector<LogEntry> &boot_;
  Memory &memory_;
  std::mt19937 &rng_;
  Stats &stats_;
  std::string error_;

  size_t next_log_ = 0;
  size_t spin_start_ = 0;
  size_t committed_log_ = 0;
  std::deque<Delivered> inflight_;
  bool dropping_ = false;
  bool redirect_now_ = false;
  bool bubble_known_ = false;
  bool bubble_prev_ = false;
  bool bubble_ready_prev_ = false;
  bool bubble_any_prev_ = false;
  bool after_redirect_ = true;
  Pending mispredict_;
  bool halted_ = false;
  uint64_t resume_cycle_ = 0;
  Delivered halt_named_{};
  uint64_t latency_from_ = 0;
  bool latency_open_ = false;
  bool fuse_check_ = false;
  unsigned fuse_idx_ = 0;
  bool block_open_ = false;
  unsigned block_idx_ = 0;
  uint64_t block_start_ = 0;
  uint64_t last_commit_cycle_ = 0;
  bool pair_next_ = false;
  unsigned pairs_left_ = 0;
  bool late_armed_ = false;
  bool late_pending_ = false;
  bool late_sent_ = false;
  uint64_t late_cycle_ = 0, late_commit_cycle_ = 0;
  unsigned late_idx_ = 0;
  bool fault_open_ = false;
  uint64_t fault_pc_ = 0;
  unsigned fault_idx_ = 0;

  uint64_t xregs_[32] = {};
  uint64_t satp_ = 0;
  unsigned priv_ = 3;
  uint8_t pmpcfg_[kPmpEntries] = {};
  uint64_t pmpaddr_[kPmpEntries] = {};

  std::vector<size_t> interrupt_points_, halt_points_;
  size_t next_interrupt_ = 0, next_halt_ = 0;
};
