#include <cstdio>
#include <cstring>

#include "harness.h"
#include "walk_race.h"

namespace {

constexpr uint64_t kHoldCycles = 40;
constexpr uint64_t kIcacheSets = 64;
constexpr size_t kIcacheWays = 8;
constexpr unsigned kProtPrivileged = 1;
constexpr unsigned kPageBits = 12;

AxiSlave *drop_listener = nullptr;

uint64_t set_of(uint64_t address) { return (address / kLineBytes) % kIcacheSets; }

}  // namespace

AxiSlave::AxiSlave(Memory &memory, std::mt19937 &rng) : memory_(memory), rng_(rng) { drop_listener = this; }

AxiSlave::~AxiSlave() {
  if (drop_listener == this) drop_listener = nullptr;
}

void axi_parity_drop(unsigned set, uint64_t tag, bool tag_flipped) {
  if (drop_listener) drop_listener->parity_drop(set, tag, tag_flipped);
}

// a flipped tag bit leaves the stored page one bit away from the line's own
void AxiSlave::parity_drop(unsigned set, uint64_t tag, bool tag_flipped) {
  for (auto timed = timed_.begin(); timed != timed_.end();) {
    uint64_t difference = (timed->address >> kPageBits) ^ tag;
    bool same = difference == 0 || (tag_flipped && __builtin_popcountll(difference) == 1);
    if (set_of(timed->address) == set && same)
      timed = timed_.erase(timed);
    else
      ++timed;
  }
}

void AxiSlave::reset() {
  outstanding_.clear();
  timed_.clear();
  timed_now_ = false;
  presented_ = -1;
  ar_pending_ = false;
  across_change_ = false;
  arready_ = false;
  priv_ = 3;
  hold_until_ = 0;
  check_ = Check();
  fill_watch_reset(0);
}

void AxiSlave::set_error_budget(unsigned lines, const std::set<uint64_t> &executed_lines) {
  error_budget_ = lines;
  executed_lines_ = executed_lines;
}

void AxiSlave::drive(Ports &ports, uint64_t cycle) {
  arready_ = (rng_() % 100) < arready_percent_ && cycle >= hold_until_;
  ports.arready = arready_;

  // a beat stays on the bus until it is taken
  if (presented_ < 0) {
    std::vector<int> candidates;
    for (size_t i = 0; i < outstanding_.size(); i++) {
      const Read &read = outstanding_[i];
      bool held = hold_last_ && read.beat == 3 && cycle < read.ready_cycle + kHoldCycles;
      if (read.ready_cycle <= cycle && !held) candidates.push_back(int(i));
    }
    if (!candidates.empty() && (rng_() % 100) < 85) presented_ = candidates[rng_() % candidates.size()];
  }

  ports.rvalid = presented_ >= 0;
  if (presented_ >= 0) {
    const Read &read = outstanding_[size_t(presented_)];
    std::memcpy(ports.rdata, read.data + 16 * read.beat, 16);
    ports.rid = read.id;
    ports.rresp = (read.error && read.beat == read.error_beat) ? read.resp : 0;
    ports.rlast = read.beat == 3;
  } else {
    std::memset(ports.rdata, 0, sizeof ports.rdata);
    ports.rid = 0;
    ports.rresp = 0;
    ports.rlast = false;
  }
}

// a held last beat replaces whatever was chosen, which is safe because rready is high out of reset
void AxiSlave::align_with_redirect(Ports &ports, uint64_t cycle) {
  timed_now_ = false;
  if (!hold_last_ || !ports.redirect_valid || ports.redirect_cause == RD_FENCE_I) return;
  for (size_t i = 0; i < outstanding_.size(); i++) {
    const Read &read = outstanding_[i];
    if (read.beat != 3 || read.ready_cycle > cycle) continue;
    presented_ = int(i);
    std::memcpy(ports.rdata, read.data + 48, 16);
    ports.rvalid = true;
    ports.rid = read.id;
    ports.rresp = (read.error && read.error_beat == 3) ? read.resp : 0;
    ports.rlast = true;
    timed_now_ = true;
    return;
  }
}

std::string AxiSlave::observe(const Ports &ports, uint64_t cycle) {
  char text[400];

  // the read first presented last cycle, now that the observation points of that cycle are in
  if (check_.valid) {
    check_.valid = false;
    std::string why;
    unsigned privileges = fill_watch_privileges(check_.id, check_.address, check_.cycle, why);
    bool privileged = check_.prot & kProtPrivileged;
    bool allowed = privileged ? (privileges & ~1u) != 0 : (privileges & 1u) != 0;
    if (!allowed) {
      std::snprintf(text, sizeof text,
                    "AXI read 0x%llx id %u presented in cycle %llu with arprot %u, but its allocating lookup had "
                    "%s (%s)",
                    (unsigned long long)check_.address, check_.id, (unsigned long long)check_.cycle, check_.prot,
                    privileges == 0 ? "no known privilege" : privileged ? "U mode only" : "M or S mode only",
                    why.c_str());
      return text;
    }
    bool either = (privileges & 1u) && (privileges & ~1u);
    if (verbose_ && (either || privileged != (check_.priv != 0)))
      std::printf("cycle %llu AXI read 0x%llx id %u arprot %u with priv_i %u, allocating lookup %s: %s\n",
                  (unsigned long long)check_.cycle, (unsigned long long)check_.address, check_.id, check_.prot,
                  check_.priv, either ? "in U or above" : privileged ? "above U" : "in U", why.c_str());
  }
  fill_watch_context(cycle, ports.priv, ports.satp, memory_);

  // a line returned with a redirect is installed, so it is not read again before it can have left the cache
  bool fence_now = ports.redirect_valid && ports.redirect_cause == RD_FENCE_I;
  if (fence_now) {
    timed_.clear();
    for (Read &read : outstanding_) read.discarded = true;
  }
  if (ports.arvalid && ports.arready) {
    for (auto timed = timed_.begin(); timed != timed_.end();) {
      if (timed->address == ports.araddr) {
        std::snprintf(text, sizeof text,
                      "AXI line 0x%llx, whose last beat returned with the redirect of cycle %llu, is read again "
                      "before it can have been replaced: the fill was not installed",
                      (unsigned long long)timed->address, (unsigned long long)timed->cycle);
        return text;
      }
      if (set_of(timed->address) == set_of(ports.araddr))
        timed = timed_.erase(timed);
      else
        ++timed;
    }
  }

  // a fill of the same set still in flight installs later and may take the line's way
  if (timed_now_) {
    if (!(ports.redirect_valid && ports.rvalid && ports.rready && ports.rlast)) {
      std::snprintf(text, sizeof text, "AXI last beat timed against a redirect was not taken in the redirect's cycle");
      return text;
    }
    const Read &read = outstanding_[size_t(presented_)];
    bool followed = false;
    for (const Read &other : outstanding_)
      followed |= &other != &read && !other.error && !other.discarded && set_of(other.address) == set_of(read.address);
    if (!read.error && !read.discarded && !followed) timed_.push_back({read.address, cycle});
    timed_returns_++;
  }

  if (ports.rvalid && ports.rready && presented_ >= 0) {
    Read &read = outstanding_[size_t(presented_)];
    if (read.beat == 3) fill_watch_last_beat(read.id, cycle);
    read.beat++;
    if (read.beat == 4) outstanding_.erase(outstanding_.begin() + presented_);
    presented_ = -1;
  }

  if (!ports.rready) return "AXI rready low out of reset";

  if (ports.priv != priv_) {
    priv_ = ports.priv;
    if (ar_pending_) across_change_ = true;
    if (hold_after_priv_) hold_until_ = cycle + 1 + hold_after_priv_;
  }

  if (ar_pending_ && (!ports.arvalid || ports.araddr != ar_address_ || ports.arid != ar_id_ ||
                      ports.arprot != ar_prot_)) {
    std::snprintf(text, sizeof text, "AXI arvalid dropped or changed before arready (was 0x%llx id %u prot %u)",
                  (unsigned long long)ar_address_, ar_id_, ar_prot_);
    return text;
  }
  bool first_cycle = !ar_pending_;
  ar_pending_ = false;
  if (!ports.arvalid) return "";

  if (first_cycle) {
    check_.valid = true;
    check_.id = ports.arid;
    check_.address = ports.araddr;
    check_.prot = ports.arprot;
    check_.cycle = cycle;
    check_.priv = priv_;
    if (!(ports.arprot & kProtPrivileged)) user_reads_++;
  }

  if (ports.araddr % kLineBytes || ports.arlen != 3 || ports.arsize != 4 || ports.arburst != 1 ||
      ports.arcache != 15 || (ports.arprot & 6) != 6 || ports.arid > 7) {
    std::snprintf(text, sizeof text,
                  "AXI read attributes addr 0x%llx len %u size %u burst %u cache %u prot %u id %u",
                  (unsigned long long)ports.araddr, ports.arlen, ports.arsize, ports.arburst, ports.arcache,
                  ports.arprot, ports.arid);
    return text;
  }
  if (!arready_) {
    ar_pending_ = true;
    ar_address_ = ports.araddr;
    ar_id_ = ports.arid;
    ar_prot_ = ports.arprot;
    return "";
  }

  for (const Read &read : outstanding_) {
    if (read.id == ports.arid) {
      std::snprintf(text, sizeof text, "AXI id %u reused before its last beat", ports.arid);
      return text;
    }
    if (read.address == ports.araddr) {
      std::snprintf(text, sizeof text, "AXI line 0x%llx read twice while outstanding",
                    (unsigned long long)ports.araddr);
      return text;
    }
  }

  if (across_change_) reads_across_change_++;
  across_change_ = false;

  Read read;
  read.id = ports.arid;
  read.address = ports.araddr;
  for (unsigned i = 0; i < kLineBytes; i++) read.data[i] = memory_.read8(read.address + i);
  read.error = false;
  read.resp = 0;
  read.error_beat = rng_() % 4;
  if (!memory_.in_memory(read.address)) {
    read.error = true;
    read.resp = 3;
  } else if (error_set_.count(read.address)) {
    read.error = true;
    read.resp = 2;
  } else if (error_budget_ > 0 && !executed_lines_.count(read.address) && rng_() % 2 == 0) {
    error_set_.insert(read.address);
    error_budget_--;
    read.error = true;
    read.resp = 2;
  }
  read.ready_cycle = cycle + 20 + rng_() % 41;
  read.beat = 0;
  read.discarded = fence_now;
  outstanding_.push_back(read);
  reads_++;
  return "";
}

void L2Tlb::reset() {
  busy_ = false;
  ready_ = false;
  req_pending_ = false;
}

void L2Tlb::force_ready(Ports &ports, bool high) {
  ready_ = high && !busy_;
  ports.tlb_req_ready = ready_;
}

void L2Tlb::drive(Ports &ports, uint64_t cycle) {
  ready_ = !busy_ && (rng_() % 100) < 70;
  ports.tlb_req_ready = ready_;
  ports.tlb_resp_valid = busy_ && done_cycle_ == cycle;
  ports.tlb_resp_ppn = result_.ppn;
  ports.tlb_resp_level = result_.level;
  ports.tlb_resp_perm = result_.perm;
  ports.tlb_resp_page_fault = result_.page_fault;
  ports.tlb_resp_access_fault = result_.access_fault;
}

std::string L2Tlb::observe(const Ports &ports, uint64_t cycle) {
  char text[160];
  if (busy_ && done_cycle_ == cycle) busy_ = false;

  if (req_pending_ && (!ports.tlb_req_valid || ports.tlb_req_vpn != req_vpn_ || ports.tlb_req_asid != req_asid_)) {
    std::snprintf(text, sizeof text, "L2 TLB request 0x%llx dropped or changed before ready",
                  (unsigned long long)req_vpn_);
    return text;
  }
  req_pending_ = false;
  if (!ports.tlb_req_valid) return "";
  if (!ready_) {
    req_pending_ = true;
    req_vpn_ = ports.tlb_req_vpn;
    req_asid_ = ports.tlb_req_asid;
    return "";
  }

  // the walk uses the root of satp_i in this cycle, whatever context the request was raised in
  unsigned asid = unsigned(ports.satp >> 44) & 0xffff;
  if (asid) asid_walks_++;
  result_ = sv39_walk(memory_, ports.satp, ports.tlb_req_vpn);
  fill_watch_walk(ports.tlb_req_vpn, result_);
  walk_context_walk(cycle, ports.tlb_req_vpn, ports.tlb_req_asid, ports.satp, result_);
  if ((ports.satp >> 60) != 8 || ports.tlb_req_asid != asid) {
    stale_walks_++;
    if (verbose_)
      std::printf("cycle %llu L2 TLB walk of 0x%llx for ASID 0x%x accepted with satp_i 0x%llx, answered from its root "
                  "(%s)\n",
                  (unsigned long long)cycle, (unsigned long long)ports.tlb_req_vpn, ports.tlb_req_asid,
                  (unsigned long long)ports.satp,
                  result_.page_fault ? "page fault" : result_.access_fault ? "access fault" : "leaf");
  }
  busy_ = true;
  done_cycle_ = cycle + 1 + rng_() % 10;
  walks_++;
  return "";
}
