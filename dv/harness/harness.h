#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "ref_decoder.h"

constexpr unsigned kSlots = 6;
constexpr unsigned kPmpEntries = 16;
constexpr uint64_t kPmpAddrMask = (1ull << 38) - 1;
constexpr uint64_t kPmpAddrBelowGranule = 0x3ff;
constexpr uint64_t kPmpAddrBelowNapot = 0x1ff;
constexpr uint64_t kLineBytes = 64;
constexpr uint64_t kPageBytes = 4096;

enum RedirectCause : unsigned {
  RD_MISPREDICT = 0,
  RD_EXCEPTION = 1,
  RD_INTERRUPT = 2,
  RD_DEBUG_HALT = 3,
  RD_FENCE_I = 4,
  RD_SFENCE_VMA = 5,
  RD_CONTEXT = 6
};

// values at the ports of nfe_top, one cycle
struct Ports {
  bool rst = false;
  bool enable = false;
  uint64_t boot_addr = 0;
  uint64_t satp = 0;
  unsigned priv = 3;
  uint8_t pmpcfg[kPmpEntries] = {};
  uint64_t pmpaddr[kPmpEntries] = {};

  bool uop_valid[kSlots] = {};
  bool uop_ready = false;
  RefUop uop[kSlots] = {};
  unsigned uop_ftq_idx[kSlots] = {};
  unsigned uop_offset[kSlots] = {};
  bool uop_last[kSlots] = {};
  bool uop_pred_taken[kSlots] = {};
  uint64_t uop_pred_target[kSlots] = {};

  bool redirect_valid = false;
  unsigned redirect_cause = 0;
  unsigned redirect_ftq_idx = 0;
  unsigned redirect_offset = 0;
  uint64_t redirect_target = 0;
  unsigned redirect_kind = 0;
  bool redirect_taken = false;
  bool redirect_rvc = false;
  uint64_t redirect_br_target = 0;
  uint64_t sfence_vaddr = 0;
  unsigned sfence_asid = 0;
  bool sfence_rs1_zero = false;
  bool sfence_rs2_zero = false;

  bool commit_valid[kSlots] = {};
  unsigned commit_ftq_idx[kSlots] = {};
  bool commit_last[kSlots] = {};

  bool arvalid = false;
  bool arready = false;
  uint64_t araddr = 0;
  unsigned arid = 0, arlen = 0, arsize = 0, arburst = 0, arprot = 0, arcache = 0;
  bool rvalid = false;
  bool rready = false;
  uint8_t rdata[16] = {};
  unsigned rid = 0;
  unsigned rresp = 0;
  bool rlast = false;

  bool tlb_req_valid = false;
  bool tlb_req_ready = false;
  uint64_t tlb_req_vpn = 0;
  unsigned tlb_req_asid = 0;
  bool tlb_resp_valid = false;
  uint64_t tlb_resp_ppn = 0;
  unsigned tlb_resp_level = 0;
  unsigned tlb_resp_perm = 0;
  bool tlb_resp_page_fault = false;
  bool tlb_resp_access_fault = false;

  unsigned events = 0;
};

// device under test behind the port struct
class Dut {
 public:
  virtual ~Dut() = default;
  // drive inputs with clk low, settle, and read outputs
  virtual void evaluate(Ports &ports) = 0;
  // rising edge
  virtual void clock() = 0;
  virtual void finish() {}
};

Dut *make_dut(int argc, char **argv, uint32_t seed);

struct Options {
  std::string elf;
  unsigned random_count = 0;
  uint32_t seed = 1;
  unsigned resolve_min = 8, resolve_max = 40;
  unsigned ready_percent = 100;
  uint64_t max_cycles = 0;
  unsigned interrupts = 0;
  unsigned debug_halts = 0;
  unsigned axi_errors = 0;
  std::vector<uint64_t> reset_at;
  unsigned parity_flips = 0;
  bool fill_at_redirect = false;
  double expect_delivery = 0;
  double expect_hit_rate = 0;
  unsigned expect_hit_latency = 0;
  bool expect_no_uoc_miss = false;
  unsigned expect_decode_latency = 0;
  unsigned expect_block_start_traps = 0;
  unsigned uoc_parity_flips = 0;
  double upc_target = 0;
  unsigned redirect_pairs = 0;
  unsigned late_mispredict = 0;
  uint64_t expect_tage_decrements = 0;
  uint64_t expect_held_hits = 0;
  unsigned ar_hold_after_priv = 0;
  unsigned arready_percent = 75;
  uint64_t expect_reads_across_change = 0;
  bool quiet = false;
  std::string work_dir;
};

// sparse byte image of physical memory
class Memory {
 public:
  bool load_elf(const std::string &path, std::string &err);
  void reset() { pages_ = initial_; }
  uint8_t read8(uint64_t address) const;
  uint64_t read64(uint64_t address) const;
  uint32_t read32(uint64_t address) const;
  void write(uint64_t address, uint64_t data, unsigned bytes);
  bool in_dram(uint64_t address) const { return address >= kDramBase && address < kDramBase + kDramBytes; }
  uint64_t entry() const { return entry_; }

  static constexpr uint64_t kDramBase = 0x80000000ull;
  static constexpr uint64_t kDramBytes = 2048ull << 20;

 private:
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_, initial_;
  uint64_t entry_ = 0;
};

struct RegWrite {
  char kind;  // 'x', 'f' or 'c'
  unsigned number;
  uint64_t value;
};

struct MemWrite {
  uint64_t address;
  uint64_t data;
  unsigned bytes;
};

struct LogEntry {
  uint64_t pc = 0;
  uint32_t bits = 0;
  bool bits_known = false;
  bool commit_seen = false;
  unsigned priv = 3;
  bool trap = false;
  unsigned cause = 0;
  uint64_t tval = 0;
  std::vector<RegWrite> regs;
  std::vector<MemWrite> stores;
};

bool run_spike(const std::string &elf, const std::string &log_path, std::string &err);
bool parse_spike_log(const std::string &log_path, uint64_t entry, std::vector<LogEntry> &boot,
                     std::vector<LogEntry> &program, std::string &err);

struct WalkResult {
  uint64_t ppn = 0;
  unsigned level = 0;
  unsigned perm = 0;
  bool page_fault = false;
  bool access_fault = false;
};

WalkResult sv39_walk(const Memory &memory, uint64_t satp, uint64_t vpn);
// translation of a fetch address for the harness's own bookkeeping, false on a fault
bool translate_fetch(const Memory &memory, uint64_t satp, unsigned priv, uint64_t va, uint64_t &pa);

class AxiSlave {
 public:
  AxiSlave(Memory &memory, std::mt19937 &rng);
  ~AxiSlave();
  void reset();
  void drive(Ports &ports, uint64_t cycle);
  // returns an empty string or a protocol error
  std::string observe(const Ports &ports, uint64_t cycle);
  void set_error_budget(unsigned lines, const std::set<uint64_t> &executed_lines);
  // hold each last beat for a redirect and return it in the redirect's cycle
  void hold_last_beats(bool on) { hold_last_ = on; }
  void align_with_redirect(Ports &ports, uint64_t cycle);
  uint64_t timed_returns() const { return timed_returns_; }
  uint64_t reads() const { return reads_; }
  uint64_t user_reads() const { return user_reads_; }
  uint64_t reads_across_change() const { return reads_across_change_; }
  // arready low for this many cycles after each change of priv_i
  void hold_after_privilege_change(unsigned cycles) { hold_after_priv_ = cycles; }
  void set_verbose(bool on) { verbose_ = on; }
  void set_arready_percent(unsigned percent) { arready_percent_ = percent; }
  uint64_t error_lines() const { return error_set_.size(); }
  // a parity error invalidated a line of this set, tag as read from the flops
  void parity_drop(unsigned set, uint64_t tag, bool tag_flipped);

 private:
  struct Read {
    unsigned id;
    uint64_t address;
    uint8_t data[kLineBytes];
    bool error;
    unsigned error_beat;
    unsigned resp;
    uint64_t ready_cycle;
    unsigned beat;
    bool discarded;
  };

  Memory &memory_;
  std::mt19937 &rng_;
  std::vector<Read> outstanding_;
  int presented_ = -1;
  bool ar_pending_ = false;
  uint64_t ar_address_ = 0;
  unsigned ar_id_ = 0;
  unsigned ar_prot_ = 0;
  unsigned priv_ = 3;
  unsigned hold_after_priv_ = 0;
  unsigned arready_percent_ = 75;
  uint64_t hold_until_ = 0;
  bool across_change_ = false;
  uint64_t reads_across_change_ = 0;

  // a read's privilege is checked once the allocations of its first cycle are seen
  struct Check {
    bool valid = false;
    unsigned id = 0;
    uint64_t address = 0;
    unsigned prot = 0;
    uint64_t cycle = 0;
    unsigned priv = 3;
  };
  Check check_;
  bool verbose_ = true;
  bool arready_ = false;
  unsigned error_budget_ = 0;
  std::set<uint64_t> executed_lines_;
  std::set<uint64_t> error_set_;
  uint64_t reads_ = 0;
  uint64_t user_reads_ = 0;

  struct Timed {
    uint64_t address, cycle;
  };
  bool hold_last_ = false;
  bool timed_now_ = false;
  uint64_t timed_returns_ = 0;
  std::vector<Timed> timed_;
};

// blocks and fill allocations from the observation points, for the privilege of each read
void fill_watch_reset(uint64_t cycle);
void fill_watch_context(uint64_t cycle, unsigned priv, uint64_t satp, const Memory &memory);
void fill_watch_blocks(bool reset, bool s0_wr, unsigned s0_idx, uint64_t s0_start, bool s1_override,
                       bool redirect_valid, bool dec_pop, unsigned dec_idx);
void fill_watch_last_beat(unsigned id, uint64_t cycle);
void fill_watch_walk(uint64_t vpn, const WalkResult &result);
unsigned fill_watch_privileges(unsigned id, uint64_t line, uint64_t cycle, std::string &why);
bool fill_watch_observed();
void fill_watch_counts(uint64_t &checked, uint64_t &either);

// parity drops reported by the I-cache flip module
void axi_parity_drop(unsigned set, uint64_t tag, bool tag_flipped);

class L2Tlb {
 public:
  L2Tlb(Memory &memory, std::mt19937 &rng) : memory_(memory), rng_(rng) {}
  void reset();
  void drive(Ports &ports, uint64_t cycle);
  std::string observe(const Ports &ports, uint64_t cycle);
  uint64_t walks() const { return walks_; }
  uint64_t asid_walks() const { return asid_walks_; }

 private:
  Memory &memory_;
  std::mt19937 &rng_;
  bool busy_ = false;
  uint64_t done_cycle_ = 0;
  WalkResult result_;
  bool ready_ = false;
  bool req_pending_ = false;
  uint64_t req_vpn_ = 0;
  unsigned req_asid_ = 0;
  uint64_t walks_ = 0;
  uint64_t asid_walks_ = 0;
};

// stall events and micro-op cache measurements from the ports and the observation points
void events_reset(uint64_t cycle);
void events_observe(const Ports &ports, uint64_t cycle);
bool events_final(std::string &err);
void events_report(FILE *out);
void uoc_report(FILE *out);
bool uoc_hit_rate(double &percent);
bool uoc_hit_latency(uint64_t &worst, uint64_t &count);
bool uoc_decode_latency(uint64_t &worst, uint64_t &count);
bool uoc_misses_in(uint64_t from, uint64_t to, uint64_t &count, uint64_t &first);
void uoc_latency_sample(uint64_t latency, unsigned ftq_idx, uint64_t block_start);
void uoc_latency_report(FILE *out, const std::string &program, uint32_t seed);
void uoc_delivered(unsigned ftq_idx);
void uoc_fault_delivered(unsigned ftq_idx);
uint64_t uoc_held_hits();
const std::string &uoc_stop_error();

// hooks for further checkers, weak so that a build may leave them out
void harness_hook_reset();
void harness_hook_cycle(uint64_t cycle, const Ports &ports);
bool harness_hook_final(std::string &err);
