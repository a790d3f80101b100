#include <svdpi.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>
#include <vector>

#include "harness.h"

namespace {

constexpr unsigned kEvents = 9;
constexpr unsigned kPredecodeCause = 7;
constexpr uint64_t kMissSlack = 3;

enum Event : unsigned {
  EV_BUBBLE = 0,
  EV_ICACHE = 1,
  EV_ITLB = 2,
  EV_UOC = 3,
  EV_OVERRIDE = 4,
  EV_PREDECODE = 5,
  EV_RECOVERY = 6,
  EV_FTQ_FULL = 7,
  EV_QUEUE_FULL = 8
};

const char *const kEventNames[kEvents] = {"delivery bubble", "I-cache miss",     "ITLB miss",
                                          "UOC miss",        "override bubble",  "predecode correction",
                                          "redirect recovery", "FTQ full",       "queue full"};

struct Sample {
  bool valid = false;
  unsigned depth = 0;
  bool reset = false;
  bool s0_wr = false;
  unsigned s0_idx = 0;
  bool s1_override = false;
  bool redirect_valid = false;
  unsigned redirect_cause = 0;
  unsigned redirect_idx = 0;
  bool tr_take = false;
  unsigned tr_idx = 0;
  bool uoc_present = false;
  bool dec_pop = false;
  unsigned dec_idx = 0;
  bool dec_hit = false;
  bool uoc_wr_valid = false;
  bool uoc_wr_ready = false;
  unsigned uoc_wr_count = 0;
};

struct Window {
  uint64_t start, end;
  bool closed;
};

struct LatencyStats {
  uint64_t count = 0, sum = 0, min = ~0ull, max = 0;
  std::map<uint64_t, uint64_t> histogram;
  uint64_t mode() const {
    uint64_t best = 0, seen = 0;
    for (const auto &entry : histogram)
      if (entry.second > seen) {
        best = entry.first;
        seen = entry.second;
      }
    return best;
  }
  void add(uint64_t value) {
    histogram[value]++;
    count++;
    sum += value;
    min = std::min(min, value);
    max = std::max(max, value);
  }
};

struct State {
  Sample sample;
  bool uoc_present = false;
  unsigned depth = 0;

  // per-run totals
  uint64_t seen[kEvents] = {};
  uint64_t counted[kEvents] = {};
  uint64_t mismatches[kEvents] = {};
  uint64_t tolerated[kEvents] = {};
  std::string error;

  // previous cycle at the ports
  bool have_previous = false;
  Ports previous;

  // recovery
  bool recovery_open = false;
  bool halted = false;

  // FTQ occupancy
  unsigned head = 0, tail = 0, count = 0;

  // fills and walks for the I-cache and ITLB bounds
  std::vector<Window> reads, walks;
  std::map<unsigned, size_t> read_by_id;
  bool ar_waiting = false;
  uint64_t ar_since = 0;
  bool walk_open = false;
  std::vector<uint64_t> icache_cycles, itlb_cycles, redirect_cycles, applied_cycles, reset_cycles;
  std::vector<size_t> first_read_after_reset;
  bool expect_first_read = true;

  // micro-op cache
  uint64_t pops = 0, hits = 0, streamed_uops = 0, uoc_wr_cycles = 0;
  std::map<unsigned, bool> path_of;
  std::map<unsigned, bool> counted_pop;
  uint64_t correct_blocks = 0, correct_hits = 0;
  LatencyStats latency_hit, latency_decoded;
};

State state;

void note(unsigned event, uint64_t cycle, bool expected, bool seen, bool tolerate) {
  if (expected == seen) return;
  if (tolerate) {
    state.tolerated[event]++;
    return;
  }
  state.mismatches[event]++;
  if (state.error.empty()) {
    state.error = "cycle " + std::to_string(cycle) + ": " + kEventNames[event] + " event (event_o bit " +
                  std::to_string(event) + ") is " + (seen ? "high" : "low") + " for the cycle, expected " +
                  (expected ? "high" : "low");
  }
}

unsigned ring(unsigned value) { return state.depth ? value % state.depth : value; }

void ftq_step(const Sample &s) {
  if (!state.depth) return;
  unsigned depth = state.depth;
  if (s.tr_take) {
    state.head = ring(s.tr_idx + 1);
    state.count = state.count ? state.count - 1 : 0;
  }
  if (s.s0_wr) {
    if (s.s1_override) {
      state.tail = ring(s.s0_idx);
    } else {
      state.tail = ring(s.s0_idx + 1);
    }
    unsigned used = (state.tail + depth - state.head) % depth;
    state.count = (used == 0 && !s.s1_override) ? depth : used;
  }
  if (s.redirect_valid) {
    state.tail = ring(s.redirect_idx + 1);
    unsigned used = (state.tail + depth - state.head) % depth;
    state.count = used == 0 ? depth : used;
  }
}

bool inside(const std::vector<Window> &windows, uint64_t cycle) {
  for (const Window &window : windows)
    if (cycle + kMissSlack >= window.start && cycle <= window.end + kMissSlack) return true;
  return false;
}

uint64_t count_in(const std::vector<uint64_t> &cycles, uint64_t from, uint64_t to) {
  return uint64_t(std::upper_bound(cycles.begin(), cycles.end(), to) -
                  std::lower_bound(cycles.begin(), cycles.end(), from));
}

bool any_in(const std::vector<uint64_t> &cycles, uint64_t from, uint64_t to) { return count_in(cycles, from, to) > 0; }

}  // namespace

extern "C" void nfe_event_dpi_sample(unsigned int ftq_depth, svBit reset, svBit s0_wr, unsigned int s0_idx,
                                     svBit s1_override, svBit redirect_valid, unsigned int redirect_cause,
                                     unsigned int redirect_idx, svBit tr_take, unsigned int tr_idx,
                                     svBit uoc_present, svBit dec_pop, unsigned int dec_idx, svBit dec_hit,
                                     svBit uoc_wr_valid, svBit uoc_wr_ready, unsigned int uoc_wr_count) {
  Sample &s = state.sample;
  s.valid = true;
  s.depth = ftq_depth;
  s.reset = reset;
  s.s0_wr = s0_wr;
  s.s0_idx = s0_idx;
  s.s1_override = s1_override;
  s.redirect_valid = redirect_valid;
  s.redirect_cause = redirect_cause;
  s.redirect_idx = redirect_idx;
  s.tr_take = tr_take;
  s.tr_idx = tr_idx;
  s.uoc_present = uoc_present;
  s.dec_pop = dec_pop;
  s.dec_idx = dec_idx;
  s.dec_hit = dec_hit;
  s.uoc_wr_valid = uoc_wr_valid;
  s.uoc_wr_ready = uoc_wr_ready;
  s.uoc_wr_count = uoc_wr_count;
  state.depth = ftq_depth;
  state.uoc_present = uoc_present;
  if (!reset && dec_pop) {
    state.path_of[dec_idx] = dec_hit;
    state.counted_pop[dec_idx] = false;
  }
}

void events_reset(uint64_t cycle) {
  state.have_previous = false;
  state.recovery_open = false;
  state.halted = false;
  state.head = state.tail = state.count = 0;
  for (Window &window : state.reads)
    if (!window.closed) {
      window.end = cycle;
      window.closed = true;
    }
  for (Window &window : state.walks)
    if (!window.closed) {
      window.end = cycle;
      window.closed = true;
    }
  state.read_by_id.clear();
  state.ar_waiting = false;
  state.walk_open = false;
  state.path_of.clear();
  state.counted_pop.clear();
  state.reset_cycles.push_back(cycle);
  state.expect_first_read = true;
}

// p is the cycle that ports.events describes, the one before the current cycle
void events_observe(const Ports &ports, uint64_t cycle) {
  const Sample s = state.sample;
  bool any = ports.uop_valid[0];

  // fills: from the first cycle arvalid is high to the last beat
  if (ports.arvalid && !state.ar_waiting) {
    state.ar_waiting = true;
    state.ar_since = cycle;
  }
  if (ports.arvalid && ports.arready) {
    state.read_by_id[ports.arid] = state.reads.size();
    state.reads.push_back({state.ar_since, cycle, false});
    if (state.expect_first_read) {
      state.first_read_after_reset.push_back(state.reads.size() - 1);
      state.expect_first_read = false;
    }
    state.ar_waiting = false;
  }
  if (ports.rvalid && ports.rready && ports.rlast) {
    auto found = state.read_by_id.find(ports.rid);
    if (found != state.read_by_id.end()) {
      state.reads[found->second].end = cycle;
      state.reads[found->second].closed = true;
      state.read_by_id.erase(found);
    }
  }

  // walks: from the first cycle of the request to the response
  if (ports.tlb_req_valid && !state.walk_open) {
    state.walk_open = true;
    state.walks.push_back({cycle, cycle, false});
  }
  if (ports.tlb_resp_valid && state.walk_open) {
    state.walks.back().end = cycle;
    state.walks.back().closed = true;
    state.walk_open = false;
  }
  if (ports.redirect_valid) state.redirect_cycles.push_back(cycle);

  if (!state.have_previous || !s.valid) {
    state.have_previous = true;
    state.previous = ports;
    if (s.valid) ftq_step(s);
    return;
  }

  const Ports &p = state.previous;
  uint64_t at = cycle - 1;
  bool seen[kEvents];
  for (unsigned e = 0; e < kEvents; e++) {
    seen[e] = (ports.events >> e) & 1;
    state.seen[e] += seen[e];
  }

  // bubble, bit-exact (the back-end model checks it too)
  bool p_any = p.uop_valid[0];
  bool bubble = p.uop_ready && !p_any;
  state.counted[EV_BUBBLE] += bubble;
  note(EV_BUBBLE, at, bubble, seen[EV_BUBBLE], false);

  if (std::getenv("NFE_EVENT_TRACE"))
    std::printf("T %llu ev %03x any %d rdy %d redir %d | ar %d/%d 0x%llx r %d last %d id %u | tlbq %d/%d resp %d | "
                "int redir %d cause %u\n",
                (unsigned long long)at, (unsigned)ports.events, p_any, p.uop_ready, p.redirect_valid, p.arvalid,
                p.arready, (unsigned long long)p.araddr, p.rvalid, p.rlast, p.rid, p.tlb_req_valid, p.tlb_req_ready,
                p.tlb_resp_valid, s.redirect_valid, s.redirect_cause);

  // I-cache and ITLB misses are bounded at the end of the run
  if (s.redirect_valid) state.applied_cycles.push_back(at);
  if (seen[EV_ICACHE]) state.icache_cycles.push_back(at);
  if (seen[EV_ITLB]) state.itlb_cycles.push_back(at);

  // micro-op cache miss, bit-exact where the observation point exists
  if (s.uoc_present) {
    bool miss = s.dec_pop && !s.dec_hit;
    state.counted[EV_UOC] += miss;
    note(EV_UOC, at, miss, seen[EV_UOC], false);
    state.pops += s.dec_pop;
    state.hits += s.dec_pop && s.dec_hit;
  }

  // override and predecode correction, bit-exact
  state.counted[EV_OVERRIDE] += s.s1_override;
  note(EV_OVERRIDE, at, s.s1_override, seen[EV_OVERRIDE], false);
  bool correction = s.redirect_valid && s.redirect_cause == kPredecodeCause;
  state.counted[EV_PREDECODE] += correction;
  note(EV_PREDECODE, at, correction, seen[EV_PREDECODE], false);

  // recovery: from the cycle a redirect or correction is applied up to the next transfer
  bool transfer = p_any && p.uop_ready;
  bool recovering = s.redirect_valid || (state.recovery_open && !transfer);
  state.counted[EV_RECOVERY] += recovering;
  note(EV_RECOVERY, at, recovering, seen[EV_RECOVERY], false);
  if (transfer) state.recovery_open = false;
  if (s.redirect_valid) {
    state.recovery_open = true;
    state.halted = s.redirect_cause == RD_DEBUG_HALT;
  }

  // FTQ full from the occupancy seen at the observation points
  bool full = state.depth && state.count >= state.depth && !state.halted;
  state.counted[EV_FTQ_FULL] += full;
  ftq_step(s);
  note(EV_FTQ_FULL, at, full, seen[EV_FTQ_FULL], false);

  // queue full: a full queue presents micro-ops; a streamed write held back by ready may also wait
  // for its turn in FTQ order, so it bounds nothing
  state.counted[EV_QUEUE_FULL] += seen[EV_QUEUE_FULL] && p_any;
  if (seen[EV_QUEUE_FULL] && !p_any) note(EV_QUEUE_FULL, at, false, true, false);

  if (s.uoc_wr_valid && s.uoc_wr_ready) {
    state.streamed_uops += s.uoc_wr_count;
    state.uoc_wr_cycles++;
  }

  state.previous = ports;
}

// a popped block counts once, when its first correct-path micro-op is delivered
void uoc_delivered(unsigned ftq_idx) {
  auto found = state.counted_pop.find(ftq_idx);
  if (found == state.counted_pop.end() || found->second) return;
  found->second = true;
  state.correct_blocks++;
  state.correct_hits += state.path_of[ftq_idx];
}

void uoc_latency_sample(uint64_t latency, unsigned ftq_idx) {
  auto found = state.path_of.find(ftq_idx);
  if (state.uoc_present && found != state.path_of.end() && found->second)
    state.latency_hit.add(latency);
  else
    state.latency_decoded.add(latency);
}

bool events_final(std::string &err) {
  // every I-cache miss cycle lies within a fill, give or take the detection and install cycles
  // a fetch flushed in the cycle it missed may never send its read
  for (uint64_t at : state.icache_cycles)
    if (!inside(state.reads, at) && !any_in(state.applied_cycles, at, at + 1)) {
      state.mismatches[EV_ICACHE]++;
      if (state.error.empty())
        state.error = "cycle " + std::to_string(at) + ": I-cache miss event high with no AXI read within " +
                      std::to_string(kMissSlack) + " cycles";
    }
  // the first fill after each reset is waited for by the demand fetch from its request to its last beat
  for (size_t index : state.first_read_after_reset) {
    const Window &read = state.reads[index];
    if (!read.closed) continue;
    uint64_t need = read.end - read.start;
    uint64_t got = count_in(state.icache_cycles, read.start - std::min(read.start, kMissSlack), read.end + kMissSlack);
    state.counted[EV_ICACHE] += need;
    if (got + 2 < need) {
      state.mismatches[EV_ICACHE]++;
      if (state.error.empty())
        state.error = "cycles " + std::to_string(read.start) + " to " + std::to_string(read.end) +
                      ": the first fill after reset counted " + std::to_string(got) + " I-cache miss cycles, expected " +
                      "at least " + std::to_string(need - 2);
    }
  }
  for (uint64_t at : state.itlb_cycles)
    if (!inside(state.walks, at) && !any_in(state.applied_cycles, at, at + 1)) {
      state.mismatches[EV_ITLB]++;
      if (state.error.empty())
        state.error = "cycle " + std::to_string(at) + ": ITLB miss event high with no walk within " +
                      std::to_string(kMissSlack) + " cycles";
    }
  for (const Window &walk : state.walks) {
    if (!walk.closed) continue;
    uint64_t from = walk.start - std::min(walk.start, kMissSlack), to = walk.end + kMissSlack;
    if (any_in(state.redirect_cycles, from, to) || any_in(state.reset_cycles, from, to)) continue;
    uint64_t need = walk.end - walk.start;
    uint64_t got = count_in(state.itlb_cycles, from, to);
    state.counted[EV_ITLB] += need;
    if (got + 1 < need) {
      state.mismatches[EV_ITLB]++;
      if (state.error.empty())
        state.error = "cycles " + std::to_string(walk.start) + " to " + std::to_string(walk.end) + ": walk counted " +
                      std::to_string(got) + " ITLB miss cycles, expected at least " + std::to_string(need - 1);
    }
  }
  if (state.error.empty()) return true;
  err = "stall events: " + state.error;
  return false;
}

void events_report(FILE *out) {
  std::fprintf(out, "stall events             event_o total, harness count, mismatches, tolerated, check\n");
  const char *const checks[kEvents] = {
      "bit-exact",
      "within a fill +-3 or flushed, first fill after reset at least its length",
      "within a walk +-3 or flushed, each walk without a redirect at least its length",
      "bit-exact",
      "bit-exact",
      "bit-exact",
      "bit-exact, debug halts included",
      "bit-exact, an entry is free from the cycle after its training step",
      "high only while a micro-op is presented"};
  for (unsigned e = 0; e < kEvents; e++) {
    if (e == EV_UOC && !state.uoc_present) {
      std::fprintf(out, "  %u %-22s %8llu  not checked: no u_uoc_align_if observation point in this build\n", e,
                   kEventNames[e], (unsigned long long)state.seen[e]);
      continue;
    }
    std::fprintf(out, "  %u %-22s %8llu %8llu %6llu %6llu  %s\n", e, kEventNames[e], (unsigned long long)state.seen[e],
                 (unsigned long long)state.counted[e], (unsigned long long)state.mismatches[e],
                 (unsigned long long)state.tolerated[e], checks[e]);
  }
}

bool uoc_hit_rate(double &percent) {
  if (!state.uoc_present || !state.correct_blocks) return false;
  percent = 100.0 * double(state.correct_hits) / double(state.correct_blocks);
  return true;
}

bool uoc_hit_latency(uint64_t &worst, uint64_t &count) {
  if (!state.uoc_present) return false;
  worst = state.latency_hit.max;
  count = state.latency_hit.count;
  return true;
}

void uoc_report(FILE *out) {
  auto ratio = [](uint64_t a, uint64_t b) { return b ? double(a) / double(b) : 0.0; };
  if (!state.uoc_present) {
    std::fprintf(out, "micro-op cache hit rate  n/a (no u_uoc_align_if observation point in this build)\n");
  } else {
    std::fprintf(out, "micro-op cache hit rate  %.2f%% (%llu of %llu correct-path blocks streamed before the closing "
                      "self-loop; target at least 95%% on a half-capacity footprint)\n",
                 100.0 * ratio(state.correct_hits, state.correct_blocks), (unsigned long long)state.correct_hits,
                 (unsigned long long)state.correct_blocks);
    std::fprintf(out, "  every dec_pop          %.2f%% (%llu of %llu, wrong-path blocks and the closing self-loop included)\n",
                 100.0 * ratio(state.hits, state.pops), (unsigned long long)state.hits, (unsigned long long)state.pops);
    std::fprintf(out, "  streamed micro-ops     %llu in %llu queue writes\n", (unsigned long long)state.streamed_uops,
                 (unsigned long long)state.uoc_wr_cycles);
  }
  auto line = [&](const char *name, const LatencyStats &l, unsigned target) {
    if (!l.count) {
      std::fprintf(out, "  %-22s none measured (target at most %u)\n", name, target);
      return;
    }
    std::fprintf(out, "  %-22s min %llu avg %.2f max %llu, most often %llu, over %llu redirects (target at most %u)%s\n",
                 name, (unsigned long long)l.min, ratio(l.sum, l.count), (unsigned long long)l.max,
                 (unsigned long long)l.mode(), (unsigned long long)l.count, target, l.max > target ? ", MISSED" : "");
  };
  std::fprintf(out, "redirect latency         cycles from the one with redirect_valid_i high to the one presenting the "
                    "first micro-op, by the path of its block (I-cache misses included)\n");
  line(state.uoc_present ? "micro-op cache hit" : "micro-op cache hit n/a", state.latency_hit, 5);
  line("I-cache and decoder", state.latency_decoded, 8);
}
