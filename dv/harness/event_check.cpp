#include <svdpi.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "harness.h"

namespace {

constexpr unsigned kEvents = 9;
constexpr unsigned kPredecodeCause = 7;
constexpr uint64_t kMissSlack = 3;
// a complete line waits up to four cycles for its install after a redirect, one more after a second
// redirect in that time
constexpr uint64_t kInstallHold = 5;
constexpr uint64_t kHoldCycles = 4;
constexpr size_t kTraceCycles = 256;
constexpr uint64_t kVpnMask = (1ull << 27) - 1;
constexpr size_t kFtqMaxDepth = 64;

// cycles after redirect_valid_i of a hit redirect without a stall, at the observation points
constexpr uint64_t kHitLatency = 5;
constexpr uint64_t kDecodeLatency = 8;
constexpr uint64_t kBlockParcels = 16;
constexpr uint64_t kS0Write = 2;
constexpr uint64_t kS0ToPop = 2;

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
  uint64_t s0_start = 0;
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
  bool uoc_wr_held = false;
  bool uoc_wr_valid = false;
  unsigned uoc_wr_count = 0;
  unsigned uoc_wr_idx = 0;
  unsigned write_banks = 0;
};

struct Block {
  unsigned idx = 0;
  uint64_t seq = 0, start = 0;
  bool hit = false, written = false;
  uint64_t pop_cycle = 0, write_cycle = 0;
};

struct Window {
  uint64_t start, end;
  bool closed;
  // line address of a read, VPN of a walk
  uint64_t key = 0;
};

// a read from its acceptance on AXI to its last beat
struct Fill {
  uint64_t accepted = 0;
  bool error = false;
};

struct Mapping {
  uint64_t vpn, ppn;
  unsigned level;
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

// one cycle at the ports and observation points, for the redirect latency causes
struct Trace {
  uint64_t at = 0;
  unsigned events = 0;
  bool ready = false;
  bool walk = false;
  uint64_t walk_vpn = 0;
  bool fill = false;
  uint64_t fill_line = 0;
  bool s0_wr = false;
  unsigned s0_idx = 0;
  bool override = false;
  bool dec_pop = false;
  unsigned dec_idx = 0;
  bool queue_write = false;
  unsigned write_banks = 0;
  bool dec_hit = false;
  bool correction = false;
};

struct PortRedirect {
  uint64_t cycle = 0;
  unsigned cause = 0;
  uint64_t target = 0;
};

struct SlowHit {
  uint64_t cycle, latency;
  unsigned cause, ftq_idx;
  uint64_t start;
  std::string stage, reason, detail;
};

// a redirect whose first block was decoded, judged once the block's last micro-op is seen
struct DecodedRedirect {
  uint64_t cycle = 0, presented = 0, latency = 0;
  unsigned cause = 0, ftq_idx = 0;
  uint64_t start = 0, first_pc = 0, first_length = 0;
  uint64_t end = 0;
  bool complete = false;
  bool translated = false;
  std::vector<Trace> window;
};

struct SlowDecode {
  uint64_t cycle, latency;
  unsigned cause, ftq_idx;
  uint64_t start;
  std::string detail;
};

struct State {
  Sample sample;
  uint64_t now = 0;
  std::deque<Trace> trace;
  PortRedirect redirect;
  std::map<unsigned, uint64_t> line_by_id;
  bool walk_busy = false;
  uint64_t walk_vpn = 0;
  std::vector<SlowHit> slow_hits;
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
  std::map<unsigned, Fill> fill_by_id;
  std::vector<uint64_t> completed, fence_cycles;
  bool ar_waiting = false;
  uint64_t ar_since = 0;
  bool walk_open = false;
  std::vector<uint64_t> icache_cycles, itlb_cycles, redirect_cycles, applied_cycles, reset_cycles;
  // predecode corrections, with the FTQ index of the block that each one cut
  std::vector<std::pair<uint64_t, unsigned>> corrections;
  std::vector<uint64_t> uoc_miss_cycles;
  uint64_t ar_line = 0;
  std::vector<Mapping> mappings;
  std::vector<DecodedRedirect> decoded_open;
  std::vector<SlowDecode> slow_decodes;
  LatencyStats latency_present, latency_read, latency_walked;
  uint64_t decoded_unseen = 0;
  std::vector<size_t> first_read_after_reset;
  bool expect_first_read = true;

  // micro-op cache
  uint64_t pops = 0, hits = 0, streamed_uops = 0, uoc_wr_cycles = 0;
  std::map<unsigned, bool> path_of;
  std::map<unsigned, bool> counted_pop;
  uint64_t correct_blocks = 0, correct_hits = 0;

  // blocks younger than a delivered fault micro-op, in fetch order by the sequence of their s0 writes
  std::map<unsigned, Block> blocks;
  std::deque<Block> flushed_writes;
  uint64_t next_seq = 0;
  bool fault_open = false;
  Block fault_block;
  uint64_t fault_cycle = 0;
  uint64_t faults = 0, faults_unseen = 0, held_hits = 0, held_before = 0, faults_with_held = 0;
  std::string stop_error;
  LatencyStats latency_hit, latency_decoded, latency_walk;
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

bool inside(const std::vector<Window> &windows, uint64_t cycle, uint64_t late = 0) {
  for (const Window &window : windows)
    if (cycle + kMissSlack >= window.start && cycle <= window.end + kMissSlack + late) return true;
  return false;
}

uint64_t count_in(const std::vector<uint64_t> &cycles, uint64_t from, uint64_t to) {
  return uint64_t(std::upper_bound(cycles.begin(), cycles.end(), to) -
                  std::lower_bound(cycles.begin(), cycles.end(), from));
}

bool any_in(const std::vector<uint64_t> &cycles, uint64_t from, uint64_t to) { return count_in(cycles, from, to) > 0; }

const char *redirect_name(unsigned cause) {
  static const char *const names[] = {"mispredict", "exception", "interrupt", "debug halt",
                                      "FENCE.I",    "SFENCE.VMA", "context",   "correction"};
  return names[cause & 7];
}

// offsets from the redirect of the cycles in [from, to] that match
template <typename Match>
std::string offsets(const std::vector<Trace> &window, uint64_t redirect, uint64_t from, uint64_t to, Match match) {
  std::string text;
  for (const Trace &t : window)
    if (t.at >= from && t.at <= to && match(t)) {
      long long offset = (long long)t.at - (long long)redirect;
      text += (text.empty() ? "" : " ") + std::string(offset < 0 ? "" : "+") + std::to_string(offset);
    }
  return text;
}

// the stage that held a hit redirect past its latency, and what the ports showed meanwhile
void classify_hit(SlowHit &hit, const std::vector<Trace> &window, uint64_t presented) {
  uint64_t r = hit.cycle;
  const Trace *s0 = nullptr, *pop = nullptr, *write = nullptr;
  for (const Trace &t : window) {
    if (!s0 && t.s0_wr && t.s0_idx == hit.ftq_idx && t.at > r) s0 = &t;
    if (!pop && t.dec_pop && t.dec_idx == hit.ftq_idx && t.at > r) pop = &t;
    if (pop && !write && t.queue_write) write = &t;
  }
  if (!s0 || !pop || !write) {
    hit.stage = "unknown";
    hit.reason = "block not seen at the observation points";
    return;
  }

  std::vector<std::string> stages, reasons, details;
  auto add = [&](const std::string &reason, const std::string &where) {
    if (where.empty()) return;
    reasons.push_back(reason);
    details.push_back(reason + " " + where);
  };
  auto ready_low = [](const Trace &t) { return !t.ready; };
  auto event = [](unsigned bit) { return [bit](const Trace &t) { return bool((t.events >> bit) & 1); }; };
  unsigned bank = unsigned(hit.start >> 5) & 3, set = unsigned(hit.start >> 6) & 63;
  if (s0->at > r + kS0Write) {
    stages.push_back("prediction");
    add("BTB or indirect write to its bank",
        offsets(window, r, r, s0->at - 1, [&](const Trace &t) { return bool((t.write_banks >> bank) & 1); }));
    add("BTB or indirect write to another bank",
        offsets(window, r, r, s0->at - 1, [&](const Trace &t) { return bool(t.write_banks & ~(1u << bank)); }));
    add("FTQ full", offsets(window, r, r + 1, s0->at - 1, event(EV_FTQ_FULL)));
    add("uop_ready_i low", offsets(window, r, r, s0->at - 1, ready_low));
  }
  if (pop->at > s0->at + kS0ToPop) {
    stages.push_back("fetch");
    add("fill of its I-cache set", offsets(window, r, r - 1, pop->at - 1, [&](const Trace &t) {
          return t.fill && ((t.fill_line >> 6) & 63) == set;
        }));
    add("fill of another set", offsets(window, r, r - 1, pop->at - 1, [&](const Trace &t) {
          return t.fill && ((t.fill_line >> 6) & 63) != set;
        }));
    add("walk", offsets(window, r, r, pop->at - 1, [](const Trace &t) { return t.walk; }));
    add("I-cache miss", offsets(window, r, s0->at, pop->at - 1, event(EV_ICACHE)));
    add("s1 override", offsets(window, r, s0->at, pop->at - 1, [](const Trace &t) { return t.override; }));
    add("uop_ready_i low", offsets(window, r, s0->at, pop->at - 1, ready_low));
  }
  if (write->at > pop->at) {
    stages.push_back("stream");
    add("queue full", offsets(window, r, pop->at, write->at - 1, event(EV_QUEUE_FULL)));
    add("uop_ready_i low", offsets(window, r, pop->at, write->at - 1, ready_low));
  }
  if (presented > write->at + 1) {
    stages.push_back("queue");
    add("uop_ready_i low", offsets(window, r, write->at, presented - 1, ready_low));
  }
  if (stages.empty()) stages.push_back("none");

  // the table groups by the kinds of evidence, the case lines give their cycles
  auto join = [](const std::vector<std::string> &items, const char *glue) {
    std::string text;
    for (const std::string &item : items) text += (text.empty() ? "" : glue) + item;
    return text;
  };
  hit.stage = join(stages, ", ");
  hit.reason = reasons.empty() ? "nothing visible" : join(reasons, ", ");
  hit.detail = "s0 +" + std::to_string(s0->at - r) + ", decision +" + std::to_string(pop->at - r) + ", queue write +" +
               std::to_string(write->at - r) + ", head +" + std::to_string(presented - r) +
               (details.empty() ? "" : "; " + join(details, "; "));
}

// physical line addresses of a fetch address, one for each mapping walked since reset
std::vector<uint64_t> physical_lines(uint64_t va, bool translated) {
  uint64_t offset = va & (kPageBytes - 1) & ~(kLineBytes - 1);
  if (!translated) return {va & ((1ull << 40) - 1) & ~(kLineBytes - 1)};
  std::vector<uint64_t> lines;
  uint64_t vpn = (va >> 12) & kVpnMask;
  for (const Mapping &mapping : state.mappings) {
    unsigned shift = 9 * mapping.level;
    uint64_t below = (1ull << shift) - 1;
    if ((mapping.vpn >> shift) != (vpn >> shift)) continue;
    uint64_t line = (((mapping.ppn & ~below) | (vpn & below)) << 12) | offset;
    if (std::find(lines.begin(), lines.end(), line) == lines.end()) lines.push_back(line);
  }
  return lines;
}

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)value);
  return text;
}

// what the ports showed between a decoded redirect and its first micro-op
std::string decode_evidence(const DecodedRedirect &open, const std::vector<uint64_t> &lines) {
  uint64_t r = open.cycle, last = open.presented - 1;
  const Trace *s0 = nullptr, *pop = nullptr;
  for (const Trace &t : open.window) {
    if (!s0 && t.s0_wr && t.s0_idx == open.ftq_idx && t.at > r) s0 = &t;
    if (!pop && t.dec_pop && t.dec_idx == open.ftq_idx && t.at >= r) pop = &t;
  }
  std::string text = std::string("s0 ") + (s0 ? "+" + std::to_string(s0->at - r) : "not seen") + ", decision " +
                     (pop ? "+" + std::to_string(pop->at - r) : "not seen") + ", head +" + std::to_string(open.latency);

  std::string names;
  for (uint64_t line : lines) names += (names.empty() ? "" : " ") + hex(line);
  text += "; lines " + names;
  uint64_t newest = 0;
  bool any = false;
  for (const Window &read : state.reads)
    if (read.closed && read.end < r && std::find(lines.begin(), lines.end(), read.key) != lines.end()) {
      newest = std::max(newest, read.end);
      any = true;
    }
  text += any ? ", last filled at " + std::to_string((long long)newest - (long long)r) : ", never filled";

  auto ready_low = [](const Trace &t) { return !t.ready; };
  auto event = [](unsigned bit) { return [bit](const Trace &t) { return bool((t.events >> bit) & 1); }; };
  unsigned set = unsigned(open.start >> 6) & 63;
  std::vector<std::pair<const char *, std::string>> items = {
      {"fill of its I-cache set",
       offsets(open.window, r, r - 1, last, [&](const Trace &t) { return t.fill && ((t.fill_line >> 6) & 63) == set; })},
      {"fill of another set",
       offsets(open.window, r, r - 1, last, [&](const Trace &t) { return t.fill && ((t.fill_line >> 6) & 63) != set; })},
      {"walk", offsets(open.window, r, r, last, [](const Trace &t) { return t.walk; })},
      {"I-cache miss", offsets(open.window, r, r, last, event(EV_ICACHE))},
      {"ITLB miss", offsets(open.window, r, r, last, event(EV_ITLB))},
      {"s1 override", offsets(open.window, r, r, last, [](const Trace &t) { return t.override; })},
      {"predecode correction", offsets(open.window, r, r, last, [](const Trace &t) { return t.correction; })},
      {"BTB or indirect write", offsets(open.window, r, r, last, [](const Trace &t) { return t.write_banks != 0; })},
      {"FTQ full", offsets(open.window, r, r + 1, last, event(EV_FTQ_FULL))},
      {"queue full", offsets(open.window, r, r, last, event(EV_QUEUE_FULL))},
      {"uop_ready_i low", offsets(open.window, r, r, last, ready_low)}};
  for (const auto &item : items)
    if (!item.second.empty()) text += "; " + std::string(item.first) + " " + item.second;
  return text;
}

// a decoded redirect counts against the bound when no line of its block was read and no page of it walked
// from the redirect to its first micro-op, and every line was filled and every page walked since reset
void judge_decoded(const DecodedRedirect &open) {
  uint64_t start = open.start;
  uint64_t limit = std::min<uint64_t>(kBlockParcels, (kPageBytes - (start & (kPageBytes - 1))) / 2);
  uint64_t end = start + 2 * limit;
  // A predecode correction of the block cuts its micro-ops short of the extent that the I-cache read, which
  // the FTQ's final prediction gave; the check does not see that end, so it takes the block's limit
  bool corrected = false;
  for (const auto &correction : state.corrections)
    corrected |= correction.first >= open.cycle && correction.second == open.ftq_idx;
  if (open.complete && !corrected) end = std::min(end, open.end);
  auto &corrections = state.corrections;
  corrections.erase(std::remove_if(corrections.begin(), corrections.end(),
                                   [&](const auto &correction) { return correction.first < open.cycle; }),
                    corrections.end());

  // a first instruction that straddles the block limit also needs the next block's first parcel
  std::vector<uint64_t> addresses;
  for (uint64_t at = start & ~(kLineBytes - 1); at < end; at += kLineBytes) addresses.push_back(at);
  if (open.first_length == 4 && open.first_pc + 2 == start + 2 * limit) addresses.push_back(open.first_pc + 2);

  std::vector<uint64_t> lines, vpns;
  bool unmapped = false;
  for (uint64_t va : addresses) {
    std::vector<uint64_t> physical = physical_lines(va, open.translated);
    unmapped |= physical.empty();
    lines.insert(lines.end(), physical.begin(), physical.end());
    uint64_t vpn = (va >> 12) & kVpnMask;
    if (std::find(vpns.begin(), vpns.end(), vpn) == vpns.end()) vpns.push_back(vpn);
  }

  uint64_t since = state.reset_cycles.empty() ? 0 : state.reset_cycles.back();
  auto overlaps = [&](const Window &window, uint64_t after) {
    return window.start <= open.presented && (!window.closed || window.end + after >= open.cycle);
  };
  bool read = state.ar_waiting && state.ar_since <= open.presented &&
              std::find(lines.begin(), lines.end(), state.ar_line) != lines.end();
  for (const uint64_t line : lines) {
    bool filled = false;
    for (const Window &window : state.reads) {
      if (window.key != line) continue;
      read |= overlaps(window, kInstallHold);
      filled |= window.closed && window.end >= since && window.end < open.cycle;
    }
    read |= !filled;
  }
  bool walked = unmapped;
  if (open.translated)
    for (const Window &window : state.walks)
      walked |= std::find(vpns.begin(), vpns.end(), window.key) != vpns.end() && overlaps(window, 0);

  if (read) {
    state.latency_read.add(open.latency);
    return;
  }
  if (walked) {
    state.latency_walked.add(open.latency);
    return;
  }
  state.latency_present.add(open.latency);
  if (open.latency > kDecodeLatency)
    state.slow_decodes.push_back(
        {open.cycle, open.latency, open.cause, open.ftq_idx, open.start, decode_evidence(open, lines)});
}

// the extent of each open decoded block from its micro-ops at the ports, up to its last one or the next redirect
void track_decoded(const Ports &ports) {
  for (auto open = state.decoded_open.begin(); open != state.decoded_open.end();) {
    for (unsigned i = 0; i < kSlots && !open->complete; i++) {
      if (!ports.uop_valid[i] || ports.uop_ftq_idx[i] != open->ftq_idx) continue;
      uint64_t length = ports.uop[i].fused ? 8 : ports.uop[i].rvc ? 2 : 4;
      open->end = std::max(open->end, ports.uop[i].pc + length);
      open->complete = ports.uop_last[i];
    }
    if (open->complete || ports.redirect_valid) {
      judge_decoded(*open);
      open = state.decoded_open.erase(open);
    } else {
      ++open;
    }
  }
}

void stop_violation(const Block &block, uint64_t delivered) {
  if (!state.stop_error.empty()) return;
  char text[320];
  std::snprintf(text, sizeof text,
                "cycle %llu: streamed micro-ops of FTQ %u (start 0x%llx, decided a %s in cycle %llu) entered the queue "
                "behind the fault micro-op of FTQ %u (start 0x%llx, delivered in cycle %llu), before the back-end "
                "redirect",
                (unsigned long long)block.write_cycle, block.idx, (unsigned long long)block.start,
                block.hit ? "hit" : "miss", (unsigned long long)block.pop_cycle, state.fault_block.idx,
                (unsigned long long)state.fault_block.start, (unsigned long long)delivered);
  state.stop_error = text;
}

// a hit decided for a block younger than a delivered fault micro-op counts as held when its micro-ops are still
// out of the queue at the back-end redirect that follows the fault, in whatever order the decision, the fault's
// delivery and the queue writes of other blocks were seen
void track_blocks(const Sample &s) {
  uint64_t cycle = state.now;

  // decisions and queue writes name blocks already in the FTQ, and a hit can be written in its decision cycle
  if (s.dec_pop) {
    auto found = state.blocks.find(s.dec_idx);
    if (found != state.blocks.end()) {
      found->second.hit = s.dec_hit;
      found->second.pop_cycle = cycle;
    }
  }
  if (s.uoc_wr_valid) {
    auto found = state.blocks.find(s.uoc_wr_idx);
    if (found != state.blocks.end()) {
      Block &block = found->second;
      if (!block.written) block.write_cycle = cycle;
      block.written = true;
      if (state.fault_open && block.seq > state.fault_block.seq) stop_violation(block, state.fault_cycle);
    }
  }

  if (s.s0_wr && !s.s1_override) {
    Block block;
    block.idx = s.s0_idx;
    block.seq = ++state.next_seq;
    block.start = s.s0_start;
    state.blocks[s.s0_idx] = block;
  }

  if (!s.redirect_valid) return;
  auto named = state.blocks.find(s.redirect_idx);
  uint64_t keep = named == state.blocks.end() ? 0 : named->second.seq;
  bool back_end = s.redirect_cause != kPredecodeCause;
  uint64_t held = 0;
  for (auto entry = state.blocks.begin(); entry != state.blocks.end();) {
    const Block &block = entry->second;
    if (block.seq <= keep) {
      ++entry;
      continue;
    }
    if (back_end && state.fault_open && block.seq > state.fault_block.seq && block.hit && !block.written) {
      held++;
      state.held_before += block.pop_cycle < state.fault_cycle;
    }
    if (block.written) {
      state.flushed_writes.push_back(block);
      if (state.flushed_writes.size() > 2 * kFtqMaxDepth) state.flushed_writes.pop_front();
    }
    entry = state.blocks.erase(entry);
  }
  if (back_end && state.fault_open) {
    state.held_hits += held;
    state.faults_with_held += held > 0;
    state.fault_open = false;
  }
}

}  // namespace

extern "C" void nfe_event_dpi_sample(unsigned int ftq_depth, svBit reset, svBit s0_wr, unsigned int s0_idx,
                                     unsigned long long s0_start, svBit s1_override, svBit redirect_valid, unsigned int redirect_cause,
                                     unsigned int redirect_idx, svBit tr_take, unsigned int tr_idx,
                                     svBit uoc_present, svBit dec_pop, unsigned int dec_idx, svBit dec_hit,
                                     svBit uoc_wr_held, svBit uoc_wr_valid, unsigned int uoc_wr_count,
                                     unsigned int uoc_wr_idx, unsigned int write_banks) {
  Sample &s = state.sample;
  s.valid = true;
  s.depth = ftq_depth;
  s.reset = reset;
  s.s0_wr = s0_wr;
  s.s0_idx = s0_idx;
  s.s0_start = s0_start;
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
  s.uoc_wr_held = uoc_wr_held;
  s.uoc_wr_valid = uoc_wr_valid;
  s.uoc_wr_count = uoc_wr_count;
  s.uoc_wr_idx = uoc_wr_idx;
  s.write_banks = write_banks;
  state.depth = ftq_depth;
  state.uoc_present = uoc_present;
  if (!reset && dec_pop) {
    state.path_of[dec_idx] = dec_hit;
    state.counted_pop[dec_idx] = false;
  }
  if (!reset) track_blocks(s);
  fill_watch_blocks(reset, s0_wr, s0_idx, s0_start, s1_override, redirect_valid, dec_pop, dec_idx);
}

void uoc_fault_delivered(unsigned ftq_idx) {
  state.faults++;
  auto found = state.blocks.find(ftq_idx);
  if (found == state.blocks.end()) {
    state.faults_unseen++;
    return;
  }
  state.fault_open = true;
  state.fault_block = found->second;
  state.fault_cycle = state.now;

  // the queue admits blocks in FTQ order, so a younger streamed write already seen followed the fault micro-op
  for (const auto &entry : state.blocks)
    if (entry.second.seq > state.fault_block.seq && entry.second.written) stop_violation(entry.second, state.now);
  for (const Block &block : state.flushed_writes)
    if (block.seq > state.fault_block.seq) stop_violation(block, state.now);
}

uint64_t uoc_held_hits() { return state.held_hits; }

const std::string &uoc_stop_error() { return state.stop_error; }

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
  state.fill_by_id.clear();
  state.ar_waiting = false;
  state.walk_open = false;
  state.path_of.clear();
  state.counted_pop.clear();
  state.trace.clear();
  state.line_by_id.clear();
  state.walk_busy = false;
  for (DecodedRedirect &open : state.decoded_open) judge_decoded(open);
  state.decoded_open.clear();
  state.mappings.clear();
  state.blocks.clear();
  state.flushed_writes.clear();
  state.fault_open = false;
  state.reset_cycles.push_back(cycle);
  state.expect_first_read = true;
}

// p is the cycle that ports.events describes, the one before the current cycle
void events_observe(const Ports &ports, uint64_t cycle) {
  const Sample s = state.sample;
  bool any = ports.uop_valid[0];

  // lines that will be installed, in the cycles of their last beats
  if (ports.redirect_valid && ports.redirect_cause == RD_FENCE_I) state.fence_cycles.push_back(cycle);
  if (ports.rvalid && ports.rready) {
    auto found = state.fill_by_id.find(ports.rid);
    if (found != state.fill_by_id.end()) {
      Fill &fill = found->second;
      fill.error |= ports.rresp != 0;
      bool discarded = !state.fence_cycles.empty() && state.fence_cycles.back() >= fill.accepted;
      if (ports.rlast && !fill.error && !discarded) state.completed.push_back(cycle);
      if (ports.rlast) state.fill_by_id.erase(found);
    }
  }
  if (ports.arvalid && ports.arready) state.fill_by_id[ports.arid] = {cycle, false};

  // fills: from the first cycle arvalid is high to the last beat
  if (ports.arvalid && !state.ar_waiting) {
    state.ar_waiting = true;
    state.ar_since = cycle;
    state.ar_line = ports.araddr & ~(kLineBytes - 1);
  }
  if (ports.arvalid && ports.arready) {
    state.read_by_id[ports.arid] = state.reads.size();
    state.reads.push_back({state.ar_since, cycle, false, ports.araddr & ~(kLineBytes - 1)});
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
    state.walks.push_back({cycle, cycle, false, ports.tlb_req_vpn & kVpnMask});
  }
  if (ports.tlb_resp_valid && state.walk_open) {
    state.walks.back().end = cycle;
    state.walks.back().closed = true;
    state.walk_open = false;
    if (!ports.tlb_resp_page_fault && !ports.tlb_resp_access_fault)
      state.mappings.push_back({state.walks.back().key, ports.tlb_resp_ppn, ports.tlb_resp_level});
  }
  track_decoded(ports);
  if (ports.redirect_valid) {
    state.redirect_cycles.push_back(cycle);
    state.redirect = {cycle, ports.redirect_cause, ports.redirect_target};
  }
  state.now = cycle;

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
    if (miss) state.uoc_miss_cycles.push_back(at);
    state.counted[EV_UOC] += miss;
    note(EV_UOC, at, miss, seen[EV_UOC], false);
    state.pops += s.dec_pop;
    state.hits += s.dec_pop && s.dec_hit;
  }

  // override and predecode correction, bit-exact
  state.counted[EV_OVERRIDE] += s.s1_override;
  note(EV_OVERRIDE, at, s.s1_override, seen[EV_OVERRIDE], false);
  bool correction = s.redirect_valid && s.redirect_cause == kPredecodeCause;
  if (correction) state.corrections.push_back({at, s.redirect_idx});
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

  Trace t;
  t.at = at;
  t.events = ports.events;
  t.ready = p.uop_ready;
  if (p.tlb_req_valid) {
    state.walk_busy = true;
    state.walk_vpn = p.tlb_req_vpn & kVpnMask;
  }
  t.walk = state.walk_busy;
  t.walk_vpn = state.walk_vpn;
  if (p.tlb_resp_valid) state.walk_busy = false;
  if (p.arvalid && p.arready) state.line_by_id[p.arid] = p.araddr;
  t.fill = p.rvalid && p.rready && p.rlast;
  t.fill_line = t.fill ? state.line_by_id[p.rid] : 0;
  t.s0_wr = s.s0_wr;
  t.s0_idx = s.s0_idx;
  t.override = s.s1_override;
  t.dec_pop = s.dec_pop;
  t.dec_idx = s.dec_idx;
  t.queue_write = s.uoc_wr_held && s.uoc_wr_valid;
  t.write_banks = s.write_banks;
  t.dec_hit = s.dec_hit;
  t.correction = s.redirect_valid && s.redirect_cause == kPredecodeCause;
  state.trace.push_back(t);
  if (state.trace.size() > kTraceCycles) state.trace.pop_front();

  if (s.uoc_wr_held && s.uoc_wr_valid) {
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

void uoc_latency_sample(uint64_t latency, unsigned ftq_idx, uint64_t block_start) {
  // the presenting cycle is not in the trace yet, the redirect is
  uint64_t presented = state.now, redirect = presented - latency;
  std::vector<Trace> window;
  for (const Trace &t : state.trace)
    if (t.at + 1 >= redirect) window.push_back(t);

  auto found = state.path_of.find(ftq_idx);
  if (!state.uoc_present || found == state.path_of.end() || !found->second) {
    state.latency_decoded.add(latency);
    auto pop = std::find_if(window.begin(), window.end(), [&](const Trace &t) {
      return t.dec_pop && t.dec_idx == ftq_idx && t.at >= redirect;
    });
    if (!state.uoc_present || pop == window.end() || pop->dec_hit || state.redirect.cycle != redirect) {
      state.decoded_unseen++;
      return;
    }
    DecodedRedirect open;
    open.cycle = redirect;
    open.presented = presented;
    open.latency = latency;
    open.cause = state.redirect.cause;
    open.ftq_idx = ftq_idx;
    open.start = block_start;
    const Ports &now = state.previous;
    open.translated = (now.satp >> 60) == 8 && now.priv < 3;
    for (unsigned i = 0; i < kSlots; i++)
      if (now.uop_valid[i] && now.uop_ftq_idx[i] == ftq_idx) {
        open.first_pc = now.uop[i].pc;
        open.first_length = now.uop[i].fused ? 8 : now.uop[i].rvc ? 2 : 4;
        break;
      }
    open.window = std::move(window);
    state.decoded_open.push_back(std::move(open));
    track_decoded(now);
    return;
  }

  // a walk of the page of the redirect target is the one allowed exclusion
  uint64_t vpn = (state.redirect.target >> 12) & kVpnMask;
  bool walked = state.redirect.cycle == redirect && std::any_of(window.begin(), window.end(), [&](const Trace &t) {
                  return t.at >= redirect && t.walk && t.walk_vpn == vpn;
                });
  if (walked) {
    state.latency_walk.add(latency);
    return;
  }
  state.latency_hit.add(latency);
  if (latency <= kHitLatency) return;

  SlowHit hit{redirect, latency, state.redirect.cause, ftq_idx, block_start, "", "", ""};
  if (state.redirect.cycle != redirect) {
    hit.stage = "unknown";
    hit.reason = "redirect not seen at the ports";
  } else {
    classify_hit(hit, window, presented);
  }
  state.slow_hits.push_back(hit);
}

// cycles in which a completed line may still wait in its fill buffer. Installs are not observable, so
// each one is placed as late as the install hold allows, one per cycle in order of the last beats.
std::vector<Window> install_waits() {
  std::vector<Window> waits;
  const std::vector<uint64_t> &done = state.completed;
  uint64_t queued = 0, run = 0, t = 0;
  size_t next = 0;
  while (next < done.size() || queued) {
    if (!queued && done[next] + 1 > t) {
      t = done[next] + 1;
      run = 0;
    }
    while (next < done.size() && done[next] < t) {
      queued++;
      next++;
    }

    // FENCE.I discards a waiting line or clears it right after its install, and reset drops it
    if (any_in(state.fence_cycles, t, t) || any_in(state.reset_cycles, t, t)) {
      queued = 0;
      t++;
      continue;
    }

    if (!waits.empty() && waits.back().end + 1 == t)
      waits.back().end = t;
    else
      waits.push_back({t, t, true});

    bool after = any_in(state.applied_cycles, t - 1, t - 1);
    bool hold = any_in(state.applied_cycles, t - std::min(t, kHoldCycles), t - 1);
    bool miss = any_in(state.icache_cycles, t - 1, t - 1);
    if (after || (hold && !miss && run < kHoldCycles)) {
      run++;
    } else {
      queued--;
      run = 0;
    }
    t++;
  }
  return waits;
}

bool events_final(std::string &err) {
#ifdef NFE_PORTS_ONLY
  // every check below reads the observation points, which a ports-only build does not have
  (void)err;
  return true;
#else
  for (const DecodedRedirect &open : state.decoded_open) judge_decoded(open);
  state.decoded_open.clear();

  // every I-cache miss cycle lies within a fill or the wait of a completed line for its install, give
  // or take the detection and install cycles
  // a fetch flushed in the cycle it missed, or reset before its read could leave, may never send it
  std::vector<Window> waits = install_waits();
  for (uint64_t at : state.icache_cycles)
    if (!inside(state.reads, at) && !inside(waits, at) && !any_in(state.applied_cycles, at, at + 1) &&
        !any_in(state.reset_cycles, at, at + kMissSlack)) {
      state.mismatches[EV_ICACHE]++;
      if (state.error.empty())
        state.error = "cycle " + std::to_string(at) + ": I-cache miss event high with no AXI read and no " +
                      "completed line waiting for its install within " + std::to_string(kMissSlack) + " cycles";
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
    // a predecode correction flushes the waiting fetch, and the walk goes on without it
    auto flush = std::lower_bound(state.applied_cycles.begin(), state.applied_cycles.end(), walk.start);
    if (flush != state.applied_cycles.end() && *flush < walk.end) to = *flush + kMissSlack;
    uint64_t need = std::min(walk.end, to - kMissSlack) - walk.start;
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
#endif
}

void events_report(FILE *out) {
#ifdef NFE_PORTS_ONLY
  std::fprintf(out, "stall events             not checked: no observation points in a ports-only build\n");
  return;
#endif
  std::fprintf(out, "stall events             event_o total, harness count, mismatches, tolerated, check\n");
  const char *const checks[kEvents] = {
      "bit-exact",
      "within a fill or a queued install +-3 or flushed, first fill after reset at least its length",
      "within a walk +-3 or flushed, each walk without a redirect at least its length up to any correction",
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
  count = state.latency_hit.count + state.latency_walk.count;
  return true;
}

bool uoc_decode_latency(uint64_t &worst, uint64_t &count) {
  if (!state.uoc_present) return false;
  worst = state.latency_present.max;
  count = state.latency_present.count;
  return true;
}

bool uoc_misses_in(uint64_t from, uint64_t to, uint64_t &count, uint64_t &first) {
  if (!state.uoc_present) return false;
  count = count_in(state.uoc_miss_cycles, from, to);
  auto found = std::lower_bound(state.uoc_miss_cycles.begin(), state.uoc_miss_cycles.end(), from);
  first = count ? *found : 0;
  return true;
}

void uoc_latency_report(FILE *out, const std::string &program, uint32_t seed) {
  if (!state.uoc_present) return;
  const LatencyStats &walk = state.latency_walk;
  if (walk.count)
    std::fprintf(out, "  excluded               %llu hit redirects whose first block waited for a walk, max %llu\n",
                 (unsigned long long)walk.count, (unsigned long long)walk.max);
  else
    std::fprintf(out, "  excluded               0 hit redirects whose first block waited for a walk\n");
  for (const SlowDecode &slow : state.slow_decodes)
    std::fprintf(out, "  slow decode: %s seed %u cycle %llu %s, FTQ %u at 0x%llx, %llu cycles (%s)\n", program.c_str(),
                 seed, (unsigned long long)slow.cycle, redirect_name(slow.cause), slow.ftq_idx,
                 (unsigned long long)slow.start, (unsigned long long)slow.latency, slow.detail.c_str());
  if (state.slow_hits.empty()) return;

  struct Row {
    uint64_t count = 0, worst = 0;
  };
  std::map<std::pair<std::string, std::string>, Row> table;
  for (const SlowHit &hit : state.slow_hits) {
    Row &row = table[{hit.stage, hit.reason}];
    row.count++;
    row.worst = std::max(row.worst, hit.latency);
  }
  std::fprintf(out, "hit redirects over %llu    by the stage that held the block and what the ports showed meanwhile\n",
               (unsigned long long)kHitLatency);
  std::fprintf(out, "  %6s %6s  %-22s %s\n", "count", "worst", "stage", "seen in the window");
  for (const auto &entry : table)
    std::fprintf(out, "  %6llu %6llu  %-22s %s\n", (unsigned long long)entry.second.count,
                 (unsigned long long)entry.second.worst, entry.first.first.c_str(), entry.first.second.c_str());
  for (const SlowHit &hit : state.slow_hits)
    std::fprintf(out, "  slow hit: %s seed %u cycle %llu %s, FTQ %u at 0x%llx, %llu cycles, held in %s (%s)\n",
                 program.c_str(), seed, (unsigned long long)hit.cycle, redirect_name(hit.cause), hit.ftq_idx,
                 (unsigned long long)hit.start, (unsigned long long)hit.latency, hit.stage.c_str(), hit.detail.c_str());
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
    std::fprintf(out, "  fault micro-ops        %llu delivered, %llu of them followed by held hits; %llu held hits, %llu of "
                      "them decided before the fault was delivered\n",
                 (unsigned long long)state.faults, (unsigned long long)state.faults_with_held,
                 (unsigned long long)state.held_hits, (unsigned long long)state.held_before);
    std::fprintf(out, "  counted as blocks younger than the fault's block, decided as hits at dec_pop, with no "
                      "u_uoc_wr_if write before the back-end redirect that follows the fault\n");
    if (state.faults_unseen)
      std::fprintf(out, "  %llu fault micro-ops of blocks not seen at the s0 write, not counted\n",
                   (unsigned long long)state.faults_unseen);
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
  line(state.uoc_present ? "micro-op cache hit" : "micro-op cache hit n/a", state.latency_hit, kHitLatency);
  if (!state.uoc_present) {
    line("I-cache and decoder", state.latency_decoded, kDecodeLatency);
    return;
  }
  line("I-cache and decoder", state.latency_present, kDecodeLatency);
  std::fprintf(out, "    counted when no line of the block was read on AXI from the redirect to the first micro-op or "
                    "up to %llu cycles before, each was filled since reset, and no page of it was walked\n",
               (unsigned long long)kInstallHold);
  auto apart = [&](const char *what, const LatencyStats &l) {
    if (l.count)
      std::fprintf(out, "  excluded               %llu decoded redirects %s, max %llu\n", (unsigned long long)l.count,
                   what, (unsigned long long)l.max);
    else
      std::fprintf(out, "  excluded               0 decoded redirects %s\n", what);
  };
  apart("whose block's lines were read or not yet filled", state.latency_read);
  apart("whose block's pages were walked or never walked", state.latency_walked);
  std::fprintf(out, "  every decoded          min %llu max %llu over %llu redirects, %llu of them without a decision of "
                    "their block seen\n",
               (unsigned long long)(state.latency_decoded.count ? state.latency_decoded.min : 0),
               (unsigned long long)state.latency_decoded.max, (unsigned long long)state.latency_decoded.count,
               (unsigned long long)state.decoded_unseen);
}
