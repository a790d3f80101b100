#include "pred_model.h"

#include <algorithm>
#include <cinttypes>
#include <cstdlib>
#include <deque>
#include <sstream>
#include <vector>

namespace pred_model {

namespace {

struct Ras {
  uint64_t entry[kRasEntries] = {};
  bool known[kRasEntries] = {};
  unsigned ptr = 0;

  void push(uint64_t value) {
    ptr = (ptr + 1) % kRasEntries;
    entry[ptr] = value & kVaMask;
    known[ptr] = true;
  }
  void pop() { ptr = (ptr + kRasEntries - 1) % kRasEntries; }
};

struct PendingWrite {
  uint64_t land = 0;
  uint64_t first_land = 0;
  int held_by = -1;
  unsigned idx = 0;
  uint64_t start = 0;
  Training t;
  bool btb_seen = false;
  bool bim_seen = false;
  unsigned tage_seen = 0;
  bool ind_seen = false;
  std::string context;
};

struct Stats {
  uint64_t predictions = 0;
  uint64_t snapshots = 0;
  uint64_t redirects = 0;
  uint64_t trainings = 0;
  uint64_t btb_writes = 0;
  uint64_t bim_writes = 0;
  uint64_t tage_writes = 0;
  uint64_t ind_writes = 0;
  uint64_t silent_trainings = 0;
  uint64_t histories = 0;
  uint64_t repairs = 0;
  uint64_t longest_discard = 0;
  uint64_t allocations = 0;
  uint64_t decrements = 0;
  uint64_t repeated_repairs = 0;
  uint64_t tops_after_reset = 0;
  uint64_t longest_history = 0;
  uint64_t cond_slots = 0;
  uint64_t tagged_directions = 0;
  uint64_t indirect_hits = 0;
  uint64_t mispredicts[8] = {};
};

// bubble measure of one taken block, from its s1 cycle to the s0 write of its target
struct TakenRecord {
  bool valid = false;
  bool open = false;
  bool released = false;
  bool main_btb = false;
  bool tagged = false;
  bool cut = false;
  uint64_t target = 0;
  uint64_t bubbles = 0;
  uint64_t full = 0;
  uint64_t replay = 0;
};

// pipeline flags and training writes of the current cycle
struct CycleState {
  uint64_t cycle = 0;
  bool flags_seen = false;
  bool s0_write = false;
  bool override = false;
  bool full = false;
  int s0_bank = -1;
  int write_bank = -1;
  int replay_bank = -1;
};

struct Model {
  // prediction arrays
  Entry btb[kBtbSets][kBtbWays];
  bool btb_valid[kBtbSets][kBtbWays] = {};
  uint8_t ctr[2][kBimEntries] = {};
  bool ctr_written[2][kBimEntries] = {};
  TageEntry tage[kTageMaxTables][2][kTageEntries];
  IndEntry ind[kIndEntries];
  Ras ras;
  History hist;
  unsigned tables = 6;

  // ftq bookkeeping
  unsigned depth = 48;
  std::vector<Block> blocks = std::vector<Block>(64);
  std::vector<uint64_t> seen_start = std::vector<uint64_t>(64);
  std::vector<unsigned> seen_ptr = std::vector<unsigned>(64);
  std::vector<uint64_t> seen_top = std::vector<uint64_t>(64);
  std::vector<History> seen_hist = std::vector<History>(64);
  std::vector<Folds> seen_folds = std::vector<Folds>(64);
  History s0_hist;
  Folds s0_folds;
  std::vector<bool> predicted = std::vector<bool>(64);
  bool started = false;
  unsigned commit_ptr = 0;
  unsigned write_ptr = 0;
  unsigned inflight = 0;
  unsigned inflight_before_cut = 0;
  std::deque<unsigned> awaiting_s1;
  std::deque<Block> released;
  std::deque<PendingWrite> writes;
  Block trained;
  bool have_trained = false;

  // chain of block starts
  bool boot_known = false;
  uint64_t boot_addr = 0;
  bool chain_known = false;
  uint64_t chain_start = 0;
  bool halted = false;
  bool redirect_cycle_valid = false;
  uint64_t redirect_cycle = 0;
  bool written_since_redirect = true;
  bool reset_mid_run = false;

  // first lookup after a redirect, which holds training when its bank is written
  bool hold_pending = false;
  uint64_t hold_cycle = 0;
  unsigned hold_cause = 0;
  uint64_t hold_target = 0;

  // bubble and replay measure
  std::vector<TakenRecord> taken = std::vector<TakenRecord>(64);
  bool interval_open = false;
  unsigned open_idx = 0;
  CycleState now;
  PredictionBubbles bubbles;

  // block-start trap measure
  BlockStartTraps traps;
  bool trap_open = false;
  bool trap_caught_up = false;
  uint64_t trap_cycle = 0;
  unsigned trap_idx = 0;
  unsigned trap_kind = 0;
  std::vector<int> trap_watch = std::vector<int>(64, -1);

  // result
  bool ok = true;
  std::string error;
  std::string context;
  Stats stats;
};

// NFE_PRED_TRACE=1 prints every final prediction and every BTB, tagged and indirect write
bool trace_writes() {
  static const bool on = [] {
    const char *value = std::getenv("NFE_PRED_TRACE");
    return value && *value && *value != '0';
  }();
  return on;
}

Model &model() {
  static Model m;
  return m;
}

std::string hex(uint64_t v) {
  char buf[32];
  snprintf(buf, sizeof buf, "0x%" PRIx64, v);
  return buf;
}

void fail(uint64_t cycle, int idx, uint64_t start, const std::string &field, const std::string &expected,
          const std::string &seen) {
  Model &m = model();
  if (!m.ok) return;
  m.ok = false;
  std::ostringstream s;
  s << "pred_model: cycle " << cycle;
  if (idx >= 0) s << " ftq " << idx;
  s << " start " << hex(start) << ": " << field << " expected " << expected << " seen " << seen;
  if (!m.context.empty()) s << " (" << m.context << ")";
  m.error = s.str();
}

void fail_num(uint64_t cycle, int idx, uint64_t start, const std::string &field, uint64_t expected,
              uint64_t seen) {
  fail(cycle, idx, start, field, hex(expected), hex(seen));
}

bool check(uint64_t cycle, int idx, uint64_t start, const std::string &field, uint64_t expected,
           uint64_t seen) {
  if (expected == seen) return true;
  fail_num(cycle, idx, start, field, expected, seen);
  return false;
}

bool in_flight(const Model &m, unsigned idx) {
  if (idx >= m.depth) return false;
  return (idx + m.depth - m.commit_ptr) % m.depth < m.inflight;
}

void apply(Model &m, const Training &t) {
  if (t.btb_we) {
    m.btb[t.btb.set][t.btb.way] = t.btb.entry;
    m.btb_valid[t.btb.set][t.btb.way] = true;
  }
  for (unsigned q = 0; q < 2; q++) {
    if (!(t.bim.we >> q & 1)) continue;
    m.ctr[q][t.bim.index] = t.bim.ctr[q];
    m.ctr_written[q][t.bim.index] = true;
  }
  for (const TageWrite &w : t.tage) m.tage[w.table][w.slot][w.index] = w.entry;
  if (t.ind.we) m.ind[t.ind.index] = t.ind.entry;
}

// a lookup sees the writes of the cycles before its launch and none of its launch cycle
void apply_landed(Model &m, uint64_t last_cycle) {
  while (!m.writes.empty() && m.writes.front().land <= last_cycle) {
    apply(m, m.writes.front().t);
    m.writes.pop_front();
  }
}

std::string describe(const Prediction &p, const Meta &meta) {
  std::ostringstream s;
  s << "model: hit " << p.hit << " end " << p.end << " taken " << p.taken << " slot " << p.taken_slot;
  for (unsigned i = 0; i < 2; i++)
    s << " | slot" << i << " v " << p.slot[i].valid << " kind " << p.slot[i].kind << " end " << p.slot[i].end
      << " target " << hex(p.slot[i].target) << " ctr " << meta.ctr[i] << (meta.ctr_known[i] ? "" : "?");
  s << " | way " << meta.hit_way << " set_valid " << meta.set_valid << " ft " << meta.entry.ft;
  s << " | hist " << p.hist_cnt << "/" << p.hist_taken;
  for (unsigned q = 0; q < 2; q++) {
    Direction d = tage_direction(meta, model().tables, q);
    s << " | slot" << q << " provider " << d.provider << " alternate " << d.alternate;
    if (d.provider >= 0)
      s << " (ctr " << meta.tage[d.provider].slot[q].ctr << " u " << meta.tage[d.provider].slot[q].u << ")";
  }
  s << " | ind idx " << meta.ind.index << " tag " << meta.ind.tag << " v " << meta.ind.entry.valid;
  return s.str();
}

void check_slot(uint64_t cycle, unsigned idx, uint64_t start, const std::string &name, const Slot &expected,
                const Slot &seen) {
  if (!check(cycle, idx, start, name + ".valid", expected.valid, seen.valid)) return;
  if (!expected.valid) return;
  check(cycle, idx, start, name + ".kind", expected.kind, seen.kind);
  check(cycle, idx, start, name + ".end", expected.end, seen.end);
  check(cycle, idx, start, name + ".target", expected.target, seen.target & kVaMask);
}

void check_entry(uint64_t cycle, unsigned idx, uint64_t start, const std::string &name, const Entry &expected,
                 const Entry &seen) {
  check(cycle, idx, start, name + ".tag", expected.tag, seen.tag);
  check(cycle, idx, start, name + ".ft", expected.ft, seen.ft);
  check_slot(cycle, idx, start, name + ".slot0", expected.slot[0], seen.slot[0]);
  check_slot(cycle, idx, start, name + ".slot1", expected.slot[1], seen.slot[1]);
}

// final prediction from the arrays, the history and the return stack, no side effects
void lookup(const Model &m, uint64_t start, uint64_t unknown_target, Prediction &p, Meta &meta, std::string &gap) {
  p = Prediction();
  meta = Meta();
  unsigned set = btb_set(start);
  uint32_t tag = btb_tag(start);
  unsigned index = bim_index(start);
  unsigned limit = block_limit(start);
  int way_hit = -1;
  for (unsigned way = 0; way < kBtbWays; way++) {
    if (m.btb_valid[set][way]) meta.set_valid |= 1u << way;
    if (way_hit < 0 && m.btb_valid[set][way] && m.btb[set][way].tag == tag) way_hit = way;
  }
  for (unsigned q = 0; q < 2; q++) {
    meta.ctr[q] = m.ctr[q][index];
    meta.ctr_known[q] = m.ctr_written[q][index];
  }

  // tagged and indirect reads, for every block
  Folds f = folds_of(m.hist, m.tables);
  for (unsigned t = 0; t < m.tables; t++) {
    TageMeta &x = meta.tage[t];
    x.index = tage_index(start, f.index[t]);
    x.tag = tage_tag(start, f.tag1[t], f.tag2[t]);
    for (unsigned q = 0; q < 2; q++) {
      const TageEntry &e = m.tage[t][q][x.index];
      if (e.valid) x.slot[q] = e;
    }
  }
  meta.ind.index = ind_index(start, f.ind);
  meta.ind.tag = ind_tag(start);
  if (m.ind[meta.ind.index].valid) meta.ind.entry = m.ind[meta.ind.index];

  if (way_hit < 0) {
    p.end = limit - 1;
    p.target = (start + 2 * limit) & kVaMask;
    return;
  }
  p.hit = true;
  meta.hit_way = way_hit;
  meta.entry = m.btb[set][way_hit];
  unsigned fall = std::min(meta.entry.ft, limit);
  for (unsigned i = 0; i < 2; i++) {
    p.slot[i] = meta.entry.slot[i];
    p.slot[i].valid = meta.entry.slot[i].valid && meta.entry.slot[i].end < fall;
  }
  for (unsigned i = 0; i < 2 && !p.taken; i++) {
    if (!p.slot[i].valid) continue;
    bool taken = true;
    if (p.slot[i].kind == kCond) {
      Direction d = tage_direction(meta, m.tables, i);
      if (d.provider < 0 && !meta.ctr_known[i] && gap.empty())
        gap = "unwritten counter of slot " + std::to_string(i) + " read (spec gap)";
      taken = d.taken;
      p.hist_cnt++;
      p.hist_taken = taken;
    }
    if (!taken) continue;
    p.taken = true;
    p.taken_slot = i;
    p.end = p.slot[i].end;
    unsigned kind = p.slot[i].kind;
    if (kind == kRet) {
      // an entry never pushed since reset holds no defined value, so the design's target is taken
      p.target = m.ras.known[m.ras.ptr] ? m.ras.entry[m.ras.ptr] : unknown_target & kVaMask;
    } else if ((kind == kInd || kind == kIcall) && meta.ind.entry.valid && meta.ind.entry.tag == meta.ind.tag) {
      p.target = meta.ind.entry.target & kVaMask;
    } else {
      p.target = p.slot[i].target;
    }
  }
  if (!p.taken) {
    p.end = fall - 1;
    p.target = (start + 2 * fall) & kVaMask;
  }
}

std::string history_words(const History &h) {
  std::string text;
  for (int word = 3; word >= 0; word--) {
    char buf[24];
    uint64_t value = 0;
    for (unsigned i = 0; i < 64; i++)
      if (h.bits[word * 64 + i]) value |= uint64_t(1) << i;
    snprintf(buf, sizeof buf, "%016" PRIx64, value);
    text += buf;
    if (word) text += "_";
  }
  return text;
}

// snapshot of the history before a block, as s0 wrote it
void check_history(Model &m, uint64_t cycle, unsigned idx, uint64_t start, const History &expected,
                   const History &seen, const Folds &seen_folds) {
  check(cycle, idx, start, "s0_snap.hist.ptr", expected.ptr, seen.ptr);
  if (expected.bits != seen.bits) {
    unsigned first = 0;
    while (expected.bits[first] == seen.bits[first]) first++;
    fail(cycle, idx, start, "s0_ghist h[255:0] (first difference at h[" + std::to_string(first) + "])",
         history_words(expected), history_words(seen));
  }
  Folds f = folds_of(expected, m.tables);
  for (unsigned t = 0; t < kTageMaxTables; t++) {
    std::string name = "s0_snap.hist.fold[" + std::to_string(t) + "]";
    check(cycle, idx, start, name + ".idx", f.index[t], seen_folds.index[t]);
    check(cycle, idx, start, name + ".tag1", f.tag1[t], seen_folds.tag1[t]);
    check(cycle, idx, start, name + ".tag2", f.tag2[t], seen_folds.tag2[t]);
  }
  check(cycle, idx, start, "s0_snap.hist.ind_fold", f.ind, seen_folds.ind);
  for (unsigned t = 0; t <= kTageMaxTables; t++)
    check(cycle, idx, start, "s0_snap.hist.drop[" + std::to_string(t) + "]", f.drop[t], seen_folds.drop[t]);
  m.stats.histories++;
}

void check_tage_meta(uint64_t cycle, unsigned idx, uint64_t start, const Meta &expected, const Meta &seen) {
  for (unsigned t = 0; t < kTageMaxTables; t++) {
    std::string name = "s1_meta.tage[" + std::to_string(t) + "]";
    check(cycle, idx, start, name + ".idx", expected.tage[t].index, seen.tage[t].index);
    check(cycle, idx, start, name + ".tag", expected.tage[t].tag, seen.tage[t].tag);
    for (unsigned q = 0; q < 2; q++) {
      std::string slot = name + ".slot[" + std::to_string(q) + "]";
      const TageEntry &a = expected.tage[t].slot[q];
      const TageEntry &b = seen.tage[t].slot[q];
      check(cycle, idx, start, slot + ".v", a.valid, b.valid);
      check(cycle, idx, start, slot + ".tag", a.tag, b.tag);
      check(cycle, idx, start, slot + ".ctr", a.ctr, b.ctr);
      check(cycle, idx, start, slot + ".u", a.u, b.u);
    }
  }
  check(cycle, idx, start, "s1_meta.ind.idx", expected.ind.index, seen.ind.index);
  check(cycle, idx, start, "s1_meta.ind.tag", expected.ind.tag, seen.ind.tag);
  check(cycle, idx, start, "s1_meta.ind.v", expected.ind.entry.valid, seen.ind.entry.valid);
  check(cycle, idx, start, "s1_meta.ind.entry.tag", expected.ind.entry.tag, seen.ind.entry.tag);
  check(cycle, idx, start, "s1_meta.ind.entry.target", expected.ind.entry.target & kVaMask,
        seen.ind.entry.target & kVaMask);
}

// bimodal or tagged write of the launch cycle to a row that the lookup reads
bool read_before_write(const Model &m, uint64_t launch, uint64_t start, const Meta &meta) {
  for (const PendingWrite &w : m.writes) {
    if (w.land != launch) continue;
    if (w.t.bim.we && w.t.bim.index == bim_index(start)) return true;
    for (const TageWrite &x : w.t.tage)
      if (x.table < m.tables && x.index == meta.tage[x.table].index) return true;
  }
  return false;
}

CycleState &cycle_state(Model &m, uint64_t cycle) {
  if (m.now.cycle != cycle) {
    m.now = CycleState();
    m.now.cycle = cycle;
  }
  return m.now;
}

int bank_of(uint64_t start) { return int(start >> 5 & 3); }

void tally(Model &m, const TakenRecord &r) {
  PredictionBubbles &b = m.bubbles;
  b.excluded_full += r.full;
  b.excluded_replay += r.replay;
  if (r.cut) {
    b.cut_taken++;
    b.excluded_redirect++;
  } else if (r.main_btb) {
    b.main_taken++;
    b.main_bubbles += r.bubbles;
    b.main_max = std::max(b.main_max, r.bubbles);
    if (r.tagged) {
      b.main_tagged_taken++;
      b.main_tagged_bubbles += r.bubbles;
      b.main_tagged_max = std::max(b.main_tagged_max, r.bubbles);
    } else {
      b.main_other_taken++;
      b.main_other_bubbles += r.bubbles;
      b.main_other_max = std::max(b.main_other_max, r.bubbles);
    }
  } else {
    b.micro_taken++;
    b.micro_bubbles += r.bubbles;
    b.micro_max = std::max(b.micro_max, r.bubbles);
  }
}

// only blocks that are released count, so blocks discarded by a redirect drop out
void settle(Model &m, unsigned idx) {
  TakenRecord &r = m.taken[idx];
  if (!r.valid) return;
  if (r.open) {
    r.released = true;
    return;
  }
  tally(m, r);
  r.valid = false;
}

void close_interval(Model &m, bool cut) {
  if (!m.interval_open) return;
  m.interval_open = false;
  TakenRecord &r = m.taken[m.open_idx];
  r.open = false;
  r.cut = cut;
  if (r.released) {
    tally(m, r);
    r.valid = false;
  }
}

// s0 holds no block before its first write and during a debug halt. Otherwise it holds the next block
// of the chain, because the chain start is checked against every block that s0 writes.
void classify_cycle(Model &m, uint64_t cycle) {
  CycleState &now = cycle_state(m, cycle);
  if (now.write_bank >= 0) m.bubbles.training_writes++;
  if (now.replay_bank >= 0) m.bubbles.replay_writes++;
  if (!now.flags_seen) return;

  if (now.s0_write) {
    if (now.s0_bank >= 0 && now.s0_bank == now.replay_bank) m.bubbles.same_bank_launches++;
    return;
  }
  bool redirected = m.redirect_cycle_valid && m.redirect_cycle == cycle;
  if (!m.started || m.halted || redirected) return;

  TakenRecord *open = m.interval_open ? &m.taken[m.open_idx] : nullptr;
  if (now.full) {
    if (open) open->full++;
  } else if (now.override) {
    if (open) open->bubbles++;
  } else if (m.chain_known && now.replay_bank == bank_of(m.chain_start)) {
    m.bubbles.replays++;
    if (open) open->replay++;
  } else {
    if (m.chain_known && now.write_bank == bank_of(m.chain_start))
      fail(cycle, -1, m.chain_start, "s0 write", "lookup launched beside the bimodal or tagged write to bank " +
                                                     std::to_string(now.write_bank), "s0 idle");
    m.bubbles.idle_without_cause++;
    if (open) open->bubbles++;
  }
}

void release_one(Model &m, uint64_t cycle) {
  unsigned idx = m.commit_ptr;
  if (!m.predicted[idx]) fail(cycle, idx, m.seen_start[idx], "release", "predicted block", "block without final prediction");
  m.released.push_back(m.blocks[idx]);
  settle(m, idx);
  m.commit_ptr = (m.commit_ptr + 1) % m.depth;
  m.inflight--;
}

// In the cycle after a redirect, a step due with a BTB or indirect write to the bank of the redirect target
// is held for the lookup of the target, whether or not s0 writes it. Every step already taken then writes one
// cycle later. The first call of each cycle decides, because the writes and the training step depend on it.
void settle_hold(Model &m, uint64_t cycle) {
  if (!m.hold_pending || cycle < m.hold_cycle) return;
  m.hold_pending = false;
  if (cycle != m.hold_cycle) return;
  m.bubbles.redirect_lookups++;
  auto due = std::find_if(m.writes.begin(), m.writes.end(), [&](const PendingWrite &w) { return w.land == cycle; });
  if (due == m.writes.end() || !(due->t.btb_we || due->t.ind.we) || bank_of(due->start) != bank_of(m.hold_target))
    return;
  m.bubbles.training_holds[m.hold_cause]++;
  uint64_t next = cycle + 1;
  for (auto w = due; w != m.writes.end() && w->land < next; ++w) {
    w->land = next++;
    w->held_by = int(m.hold_cause);
  }
}

// a write in a cycle without a due step, most often one that training should have held
void unexpected_write(Model &m, uint64_t cycle, const std::string &field, const std::string &seen) {
  static const char *const causes[] = {"mispredict", "exception", "interrupt", "debug halt",
                                       "FENCE.I",    "SFENCE.VMA", "context",   "correction"};
  for (const PendingWrite &w : m.writes)
    if (w.first_land == cycle && w.land > cycle && w.held_by >= 0) {
      fail(cycle, w.idx, w.start, field,
           "no write, the step writes in cycle " + std::to_string(w.land) +
               " because training was held for the first lookup after the " + causes[w.held_by] + " redirect",
           seen);
      return;
    }
  fail(cycle, -1, 0, field, "no write", seen);
}

void reset_control(Model &m) {
  if (m.stats.predictions) m.reset_mid_run = true;
  for (auto &set : m.btb_valid)
    for (bool &v : set) v = false;
  m.ras.ptr = 0;
  for (unsigned i = 0; i < kRasEntries; i++) {
    m.ras.entry[i] = 0;
    m.ras.known[i] = true;
  }
  for (auto &table : m.tage)
    for (auto &half : table)
      for (TageEntry &e : half) e.valid = false;
  for (IndEntry &e : m.ind) e.valid = false;
  m.hist = History();
  m.started = false;
  m.commit_ptr = 0;
  m.write_ptr = 0;
  m.inflight = 0;
  m.awaiting_s1.clear();
  m.released.clear();
  m.writes.clear();
  std::fill(m.predicted.begin(), m.predicted.end(), false);
  m.chain_known = m.boot_known;
  m.chain_start = m.boot_addr;
  m.halted = false;
  m.redirect_cycle_valid = false;
  m.hold_pending = false;
  m.written_since_redirect = true;
  for (TakenRecord &r : m.taken) r = TakenRecord();
  m.interval_open = false;
  m.now = CycleState();
  m.trap_open = false;
  std::fill(m.trap_watch.begin(), m.trap_watch.end(), -1);
}

}  // namespace

unsigned block_limit(uint64_t start) {
  unsigned rest = (4096 - (start & 0xfff)) / 2;
  return std::min(rest, kBlockParcels);
}

unsigned btb_set(uint64_t start) { return ((start >> 5) ^ ((start >> 1 & 0xf) << 6)) & (kBtbSets - 1); }

uint32_t btb_tag(uint64_t start) { return (start >> 15 & 0xffff) << 4 | (start >> 1 & 0xf); }

unsigned bim_index(uint64_t start) { return ((start >> 5) ^ ((start >> 1 & 0xf) << 8)) & (kBimEntries - 1); }

bool entry_equal(const Entry &a, const Entry &b) {
  if (a.tag != b.tag || a.ft != b.ft) return false;
  for (unsigned i = 0; i < 2; i++) {
    if (a.slot[i].valid != b.slot[i].valid) return false;
    if (!a.slot[i].valid) continue;
    if (a.slot[i].kind != b.slot[i].kind || a.slot[i].end != b.slot[i].end ||
        (a.slot[i].target & kVaMask) != (b.slot[i].target & kVaMask))
      return false;
  }
  return true;
}

unsigned history_length(unsigned tables, unsigned table) {
  static const unsigned kLengths[5][kTageMaxTables] = {
      {8, 32, 101, 256, 0, 0, 0, 0},
      {8, 20, 51, 128, 256, 0, 0, 0},
      {8, 16, 32, 64, 128, 256, 0, 0},
      {8, 14, 25, 45, 81, 144, 256, 0},
      {8, 13, 20, 32, 52, 84, 137, 256},
  };
  if (tables < 4 || tables > 8 || table >= tables) return 0;
  return kLengths[tables - 4][table];
}

unsigned fold(const History &h, unsigned length, unsigned width) {
  unsigned value = 0;
  for (unsigned i = 0; i < length; i++)
    if (h.bits[i]) value ^= 1u << (i % width);
  return value;
}

void shift(History &h, bool taken) {
  h.bits <<= 1;
  h.bits[0] = taken;
  h.ptr = (h.ptr + 1) % kHistBuffer;
}

Folds folds_of(const History &h, unsigned tables) {
  Folds f;
  for (unsigned t = 0; t < tables && t < kTageMaxTables; t++) {
    unsigned length = history_length(tables, t);
    f.index[t] = fold(h, length, 7);
    f.tag1[t] = fold(h, length, 9);
    f.tag2[t] = fold(h, length, 8);
    for (unsigned j = 0; j < 3; j++) f.drop[t] |= unsigned(h.bits[length - 1 - j]) << j;
  }
  f.ind = fold(h, kIndHistLength, 7);
  for (unsigned j = 0; j < 3; j++) f.drop[kTageMaxTables] |= unsigned(h.bits[kIndHistLength - 1 - j]) << j;
  return f;
}

unsigned tage_index(uint64_t start, unsigned index_fold) {
  unsigned high = unsigned((start >> 7) ^ (start >> 14) ^ ((start >> 1 & 0xf) << 3) ^ index_fold) & 0x7f;
  return high << 2 | unsigned(start >> 5 & 3);
}

unsigned tage_tag(uint64_t start, unsigned tag1_fold, unsigned tag2_fold) {
  return unsigned((start >> 21) ^ ((start >> 1 & 0xf) << 5) ^ tag1_fold ^ (uint64_t(tag2_fold) << 1)) & 0x1ff;
}

unsigned ind_index(uint64_t start, unsigned ind_fold) { return tage_index(start, ind_fold); }

unsigned ind_tag(uint64_t start) { return unsigned((start >> 21) ^ ((start >> 1 & 0xf) << 5)) & 0x1ff; }

bool tage_hit(const TageMeta &meta, unsigned slot) {
  return meta.slot[slot].valid && meta.slot[slot].tag == meta.tag;
}

Direction tage_direction(const Meta &meta, unsigned tables, unsigned slot) {
  Direction d;
  for (int t = int(std::min(tables, kTageMaxTables)) - 1; t >= 0; t--) {
    if (!tage_hit(meta.tage[t], slot)) continue;
    if (d.provider < 0) {
      d.provider = t;
    } else {
      d.alternate = t;
      break;
    }
  }
  d.taken = d.provider >= 0 ? meta.tage[d.provider].slot[slot].ctr >= 4 : meta.ctr[slot] >= 2;
  return d;
}

bool tage_equal(const TageEntry &a, const TageEntry &b) {
  return a.valid == b.valid && a.tag == b.tag && a.ctr == b.ctr && a.u == b.u;
}

// tagged-table update of one executed cond slot
void train_tage(const Block &b, unsigned tables, unsigned q, bool direction, Training &t) {
  const Meta &m = b.meta;
  Direction look = tage_direction(m, tables, q);
  bool mispredicted = direction != look.taken;

  TageEntry next[kTageMaxTables];
  bool role[kTageMaxTables] = {};
  for (unsigned x = 0; x < tables; x++) next[x] = m.tage[x].slot[q];

  auto step = [](unsigned value, bool up, unsigned top) { return up ? std::min(value + 1, top) : (value ? value - 1 : 0); };

  if (look.provider >= 0) {
    TageEntry &e = next[look.provider];
    bool provider_taken = e.ctr >= 4;
    bool alternate_taken = look.alternate >= 0 ? m.tage[look.alternate].slot[q].ctr >= 4 : m.ctr[q] >= 2;
    role[look.provider] = true;
    e.ctr = step(e.ctr, direction, 7);
    if (provider_taken != alternate_taken) e.u = step(e.u, provider_taken == direction, 3);

    if (m.tage[look.provider].slot[q].u == 0 && look.alternate >= 0) {
      TageEntry &a = next[look.alternate];
      role[look.alternate] = true;
      a.ctr = step(a.ctr, direction, 7);
    }
  }

  if (mispredicted) {
    unsigned first = look.provider >= 0 ? unsigned(look.provider) + 1 : 0;
    int chosen = -1;
    for (unsigned x = first; x < tables && chosen < 0; x++)
      if (!m.tage[x].slot[q].valid || m.tage[x].slot[q].u == 0) chosen = int(x);
    if (chosen >= 0) {
      TageEntry &e = next[chosen];
      e.valid = true;
      e.tag = m.tage[chosen].tag;
      e.ctr = direction ? 4 : 3;
      e.u = 0;
      role[chosen] = true;
      t.allocations++;
    } else if (first < tables) {
      t.decrements++;
      for (unsigned x = first; x < tables; x++) {
        next[x].u = step(next[x].u, false, 3);
        role[x] = true;
      }
    }
  }

  for (unsigned x = 0; x < tables; x++) {
    if (!role[x]) continue;
    next[x].valid = true;
    if (tage_equal(next[x], m.tage[x].slot[q])) continue;
    TageWrite w;
    w.table = x;
    w.slot = q;
    w.index = m.tage[x].index;
    w.entry = next[x];
    t.tage.push_back(w);
  }
}

Training train_block(const Block &b, unsigned tables) {
  Training t;
  const Prediction &p = b.pred;
  const Meta &m = b.meta;
  const Redirect &r = b.redirect;
  bool include = b.has_redirect && r.include;
  unsigned length = r.rvc ? 1 : 2;

  // last executed parcel
  int last;
  if (!b.has_redirect)
    last = p.end;
  else if (include)
    last = int(r.offset + length) - 1;
  else
    last = int(r.offset) - 1;

  // working slots with the position they came from, -1 for new
  struct Work {
    bool valid;
    Slot slot;
    int origin;
  };
  Entry e;
  Work w[2];
  if (p.hit) {
    e = m.entry;
    for (int i = 0; i < 2; i++) w[i] = {e.slot[i].valid, e.slot[i], i};
  } else {
    e.tag = btb_tag(b.start);
    e.ft = 16;
    for (int i = 0; i < 2; i++) w[i] = {false, Slot(), i};
  }

  bool cleared = false;
  bool inserted = false;
  if (include) {
    unsigned end = unsigned(last);
    if (r.kind == kNone) {
      for (auto &x : w)
        if (x.valid && x.slot.end == end) {
          x.valid = false;
          cleared = true;
        }
    } else if (end >= b.limit) {
      uint64_t first = (b.start + 2 * r.offset) & kVaMask;
      uint64_t tail = first + 2 * length - 1;
      bool crosses_page = (first >> 12) != (tail >> 12);
      if (!crosses_page) {
        e.ft = r.offset;
        for (auto &x : w)
          if (x.valid && x.slot.end >= r.offset) {
            x.valid = false;
            cleared = true;
          }
      }
    } else {
      int match = -1;
      for (int i = 0; i < 2 && match < 0; i++)
        if (w[i].valid && w[i].slot.end == end) match = i;
      bool insert = false;
      if (match == 0 && r.kind != kCond) {
        w[0].valid = false;
        cleared = true;
        insert = true;
      } else if (match >= 0) {
        w[match].slot.kind = r.kind;
        w[match].slot.target = r.br_target & kVaMask;
      } else if (r.taken) {
        insert = true;
      }

      // insertion by end offset
      if (insert) {
        inserted = true;
        Work fresh{true, Slot{true, r.kind, end, r.br_target & kVaMask}, -1};
        std::vector<Work> list;
        for (auto &x : w)
          if (x.valid) list.push_back(x);
        list.push_back(fresh);
        std::stable_sort(list.begin(), list.end(),
                         [](const Work &a, const Work &c) { return a.slot.end < c.slot.end; });
        if (list.size() == 3) {
          int drop = -1;
          for (int i = 0; i < 3; i++)
            if (list[i].origin >= 0 && (drop < 0 || list[i].slot.end >= list[drop].slot.end)) drop = i;
          list.erase(list.begin() + drop);
        }
        w[0].valid = false;
        w[1].valid = false;
        if (list.size() == 1) {
          w[list[0].slot.kind == kCond ? 0 : 1] = list[0];
        } else if (list[0].slot.kind == kCond) {
          w[0] = list[0];
          w[1] = list[1];
        } else {
          w[1] = list[0];
        }
        if (e.ft <= end) e.ft = 16;
      }
    }
  }
  for (int i = 0; i < 2; i++) {
    e.slot[i] = w[i].slot;
    e.slot[i].valid = w[i].valid;
  }

  // btb write
  bool differs = !p.hit || !entry_equal(e, m.entry);
  bool allowed = (include && r.kind != kNone) || cleared;
  t.btb_we = differs && allowed && (p.hit || inserted);
  t.btb.set = btb_set(b.start);
  t.btb.entry = e;
  if (p.hit) {
    t.btb.way = m.hit_way;
  } else {
    t.btb.way = (b.start >> 15) & 3;
    for (unsigned way = 0; way < kBtbWays; way++)
      if (!(m.set_valid >> way & 1)) {
        t.btb.way = way;
        break;
      }
  }

  // counters
  t.bim.index = bim_index(b.start);
  for (int q = 0; q < 2; q++) {
    if (!w[q].valid || w[q].slot.kind != kCond) continue;
    int origin = w[q].origin;
    unsigned end = w[q].slot.end;
    bool named = include && int(end) == last;
    bool active = origin >= 0 && p.slot[origin].valid && p.slot[origin].kind == kCond;
    bool executed = int(end) <= last && (active || named);
    bool taken;
    if (named && r.kind == kCond)
      taken = r.taken;
    else if (!b.has_redirect && active && p.taken && int(p.taken_slot) == origin)
      taken = true;
    else
      taken = false;

    if (active) {
      if (!m.ctr_known[origin] && t.spec_error.empty())
        t.spec_error = "counter of slot " + std::to_string(origin) + " read before it was written";
      unsigned value = m.ctr[origin];
      if (executed) value = taken ? std::min(value + 1, 3u) : (value ? value - 1 : 0);
      t.bim.ctr[q] = value;
      if (origin != q || value != m.ctr[origin] || !m.ctr_known[origin]) t.bim.we |= 1u << q;
    } else {
      t.bim.ctr[q] = executed && taken ? 2 : 1;
      t.bim.we |= 1u << q;
    }
  }

  // tagged tables, by the slot positions of the prediction
  for (unsigned q = 0; q < 2; q++) {
    const Slot &x = p.slot[q];
    if (!x.valid || x.kind != kCond || int(x.end) > last) continue;
    bool direction;
    if (include && int(x.end) == last && r.kind == kCond)
      direction = r.taken;
    else
      direction = !b.has_redirect && p.taken && p.taken_slot == q;
    train_tage(b, tables, q, direction, t);
  }

  // indirect table
  if (include && (r.kind == kInd || r.kind == kIcall) && last < int(b.limit)) {
    IndEntry e;
    e.valid = true;
    e.tag = m.ind.tag;
    e.target = r.br_target & kVaMask;
    const IndEntry &old = m.ind.entry;
    if (!(old.valid && old.tag == e.tag && (old.target & kVaMask) == e.target)) {
      t.ind.we = true;
      t.ind.index = m.ind.index;
      t.ind.entry = e;
    }
  }
  return t;
}

void config(unsigned ftq_depth, unsigned tage_tables) {
  Model &m = model();
  m.depth = std::max(1u, std::min(ftq_depth, 64u));
  m.tables = std::max(4u, std::min(tage_tables, kTageMaxTables));
}

void s0_history(const History &h, const Folds &folds) {
  Model &m = model();
  m.s0_hist = h;
  m.s0_folds = folds;
}

void boot(uint64_t addr) {
  Model &m = model();
  m.boot_known = true;
  m.boot_addr = addr & kVaMask;
  m.chain_known = true;
  m.chain_start = m.boot_addr;
}

void pipe_state(uint64_t cycle, bool s0_write, bool override, bool full) {
  settle_hold(model(), cycle);
  CycleState &now = cycle_state(model(), cycle);
  now.flags_seen = true;
  now.s0_write = s0_write;
  now.override = override;
  now.full = full;
}

void commit(uint64_t cycle, unsigned idx, bool last) {
  Model &m = model();
  settle_hold(m, cycle);
  if (!in_flight(m, idx) || !m.predicted[idx]) {
    fail(cycle, idx, 0, "commit", "entry in flight", "entry " + std::to_string(idx));
    return;
  }
  while (m.commit_ptr != idx) release_one(m, cycle);
  if (last) release_one(m, cycle);
}

void redirect(uint64_t cycle, const Redirect &given) {
  Model &m = model();
  if (!m.written_since_redirect) m.stats.repeated_repairs++;
  m.written_since_redirect = false;
  m.redirect_cycle_valid = true;
  m.redirect_cycle = cycle;
  m.stats.redirects++;
  settle_hold(m, cycle);
  m.hold_pending = given.cause != kDebugHalt;
  m.hold_cycle = cycle + 1;
  m.hold_cause = given.cause & 7;
  m.hold_target = given.target & kVaMask;
  close_interval(m, true);

  Redirect r = given;
  r.target &= kVaMask;
  r.br_target &= kVaMask;
  if (r.cause != kPredecode) {
    bool include = r.cause != kException && r.cause != kInterrupt && r.cause != kDebugHalt;
    check(cycle, r.idx, r.target, "redirect inclusive", include, given.include);
    r.include = include;
  }
  if (r.cause != kMispredict && r.cause != kPredecode) {
    r.kind = kNone;
    r.taken = false;
  }

  // commits of the same cycle go first, so the named entry may already be released
  bool released = !in_flight(m, r.idx) && !m.released.empty() && m.released.back().idx == r.idx &&
                  m.commit_ptr == (r.idx + 1) % m.depth;
  if (!released && (!in_flight(m, r.idx) || !m.predicted[r.idx])) {
    fail(cycle, r.idx, r.target, "redirect entry", "predicted entry in flight or the youngest released",
         "entry " + std::to_string(r.idx));
    return;
  }
  Block &b = released ? m.released.back() : m.blocks[r.idx];
  b.has_redirect = true;
  b.redirect = r;

  // cut the ring after the named entry
  unsigned kept = released ? 0 : (r.idx + m.depth - m.commit_ptr) % m.depth + 1;
  m.inflight_before_cut = released ? m.inflight : m.inflight > kept ? m.inflight - kept : 0;
  m.inflight = kept;
  m.write_ptr = (r.idx + 1) % m.depth;
  for (unsigned idx : m.awaiting_s1) m.predicted[idx] = false;
  m.awaiting_s1.clear();

  // return stack repair
  m.ras.ptr = b.snap_ptr;
  m.ras.entry[b.snap_ptr] = b.snap_top;
  m.ras.known[b.snap_ptr] = b.snap_top_known;
  if (r.include) {
    uint64_t pc = (b.start + 2 * r.offset) & kVaMask;
    if (r.kind == kCall || r.kind == kIcall) m.ras.push(pc + (r.rvc ? 2 : 4));
    if (r.kind == kRet) m.ras.pop();
  }

  // history repair: not-taken bits of the cond slots before the named offset, then the named branch
  unsigned discarded = m.inflight_before_cut;
  m.stats.longest_discard = std::max<uint64_t>(m.stats.longest_discard, discarded);
  m.stats.longest_history =
      std::max<uint64_t>(m.stats.longest_history, (m.hist.ptr + kHistBuffer - b.snap_hist.ptr) % kHistBuffer);
  m.hist = b.snap_hist;
  for (unsigned q = 0; q < 2; q++)
    if (b.pred.slot[q].valid && b.pred.slot[q].kind == kCond && b.pred.slot[q].end < r.offset) shift(m.hist, false);
  if (r.include && r.kind == kCond) shift(m.hist, r.taken);
  m.stats.repairs++;
  if (r.cause == kMispredict) m.stats.mispredicts[r.kind & 7]++;

  m.chain_known = true;
  m.chain_start = r.target;
  m.halted = r.cause == kDebugHalt;

  // exceptions and interrupts release the named entry, everything older has committed; the entry
  // that a debug halt names stays until the redirect that ends the halt names it again
  if (r.cause == kException || r.cause == kInterrupt) {
    m.trap_open = r.offset == 0 && !released;
    if (m.trap_open) {
      m.trap_kind = r.cause == kException ? 0 : 1;
      m.traps.redirects[m.trap_kind]++;
      m.trap_cycle = cycle;
      m.trap_idx = r.idx;
      m.trap_caught_up = false;
    }
    while (m.inflight) release_one(m, cycle);
  }
}

void s1(uint64_t cycle, unsigned idx, const Prediction &seen, const Meta &seen_meta) {
  Model &m = model();
  settle_hold(m, cycle);
  if (m.redirect_cycle_valid && m.redirect_cycle == cycle) return;
  if (m.awaiting_s1.empty() || m.awaiting_s1.front() != idx) {
    fail(cycle, idx, 0, "s1 index", m.awaiting_s1.empty() ? "no block" : std::to_string(m.awaiting_s1.front()),
         std::to_string(idx));
    return;
  }
  m.awaiting_s1.pop_front();
  if (cycle >= 2) apply_landed(m, cycle - 2);

  // chain of block starts
  Block &b = m.blocks[idx];
  b = Block();
  b.idx = idx;
  uint64_t start = m.chain_known ? m.chain_start : m.seen_start[idx];
  check(cycle, idx, start, "block start", start, m.seen_start[idx]);
  b.start = start;
  b.limit = block_limit(start);

  // snapshot before the block's own update
  b.snap_ptr = m.ras.ptr;
  b.snap_top = m.ras.entry[m.ras.ptr];
  b.snap_top_known = m.ras.known[m.ras.ptr];
  check(cycle, idx, start, "s0_snap.ras_ptr", b.snap_ptr, m.seen_ptr[idx]);
  if (b.snap_top_known) {
    check(cycle, idx, start, "s0_snap.ras_top", b.snap_top, m.seen_top[idx] & kVaMask);
    if (m.reset_mid_run) m.stats.tops_after_reset++;
  }
  b.snap_hist = m.hist;
  check_history(m, cycle, idx, start, m.hist, m.seen_hist[idx], m.seen_folds[idx]);
  m.stats.snapshots++;

  // lookup
  std::string gap;
  lookup(m, start, seen.target, b.pred, b.meta, gap);
  if (!gap.empty()) fail(cycle, idx, start, "model", "written counter", gap);
  Prediction &p = b.pred;
  Meta &meta = b.meta;
  if (cycle >= 1 && read_before_write(m, cycle - 1, start, meta)) m.bubbles.read_old_lookups++;

  // compare
  m.context = describe(p, meta);
  check(cycle, idx, start, "s1_pred.btb_hit", p.hit, seen.hit);
  check(cycle, idx, start, "s1_pred.taken", p.taken, seen.taken);
  check(cycle, idx, start, "s1_pred.end_off", p.end, seen.end);
  if (p.taken) check(cycle, idx, start, "s1_pred.taken_slot", p.taken_slot, seen.taken_slot);
  check(cycle, idx, start, "s1_pred.target", p.target, seen.target & kVaMask);
  check_slot(cycle, idx, start, "s1_pred.slot0", p.slot[0], seen.slot[0]);
  check_slot(cycle, idx, start, "s1_pred.slot1", p.slot[1], seen.slot[1]);
  check(cycle, idx, start, "s1_meta.set_valid", meta.set_valid, seen_meta.set_valid);
  if (p.hit) {
    check(cycle, idx, start, "s1_meta.hit_way", meta.hit_way, seen_meta.hit_way);
    check_entry(cycle, idx, start, "s1_meta.entry", meta.entry, seen_meta.entry);
    for (unsigned q = 0; q < 2; q++)
      if (p.slot[q].valid && p.slot[q].kind == kCond)
        check(cycle, idx, start, "s1_meta.bim_ctr" + std::to_string(q), meta.ctr[q], seen_meta.ctr[q]);
  }
  check(cycle, idx, start, "s1_pred.hist_cnt", p.hist_cnt, seen.hist_cnt);
  check(cycle, idx, start, "s1_pred.hist_taken", p.hist_taken, seen.hist_taken);
  check_tage_meta(cycle, idx, start, meta, seen_meta);
  if (trace_writes()) printf("pred_trace: cycle %" PRIu64 " ftq %u start 0x%" PRIx64 " %s\n", cycle, idx, start, m.context.c_str());
  m.context.clear();
  m.stats.predictions++;
  for (unsigned q = 0; q < 2; q++) {
    if (!p.slot[q].valid || p.slot[q].kind != kCond) continue;
    m.stats.cond_slots++;
    if (tage_direction(meta, m.tables, q).provider >= 0) m.stats.tagged_directions++;
  }
  if (p.taken && (p.slot[1].kind == kInd || p.slot[1].kind == kIcall) && p.taken_slot == 1 &&
      meta.ind.entry.valid && meta.ind.entry.tag == meta.ind.tag)
    m.stats.indirect_hits++;

  // return stack update by the taken slot
  if (p.taken) {
    unsigned kind = p.slot[p.taken_slot].kind;
    if (kind == kCall || kind == kIcall) m.ras.push(start + 2 * (p.end + 1));
    if (kind == kRet) m.ras.pop();
  }
  for (unsigned k = 0; k < p.hist_cnt; k++) shift(m.hist, k + 1 == p.hist_cnt && p.hist_taken);
  m.predicted[idx] = true;
  m.chain_known = true;
  m.chain_start = p.target;

  // open the bubble measure of a taken block
  if (p.taken) {
    close_interval(m, true);
    TakenRecord &r = m.taken[idx];
    r = TakenRecord();
    r.valid = true;
    r.open = true;
    r.main_btb = cycle_state(m, cycle).override;
    r.tagged = p.slot[p.taken_slot].kind == kCond && tage_direction(meta, m.tables, p.taken_slot).provider >= 0;
    r.target = p.target;
    m.interval_open = true;
    m.open_idx = idx;
  }
}

void s0(uint64_t cycle, unsigned idx, uint64_t start, unsigned snap_ptr, uint64_t snap_top, bool override) {
  Model &m = model();
  settle_hold(m, cycle);
  if (override) return;
  if (m.redirect_cycle_valid && m.redirect_cycle == cycle) return;
  if (m.halted) {
    fail(cycle, idx, start, "s0 write", "none after a debug halt", "block written");
    return;
  }
  if (!m.started) {
    m.started = true;
    m.commit_ptr = idx % m.depth;
    m.write_ptr = idx % m.depth;
  }
  if (!check(cycle, idx, start, "s0_idx", m.write_ptr, idx)) return;
  if (m.inflight >= m.depth) {
    fail(cycle, idx, start, "s0 write", "room in the FTQ", "write into a full FTQ");
    return;
  }
  m.trap_watch[idx] = -1;
  if (m.trap_open && m.trap_caught_up && cycle == m.trap_cycle + 1 && idx == (m.trap_idx + 1) % m.depth)
    m.trap_watch[idx] = int(m.trap_kind);
  m.seen_start[idx] = start & kVaMask;
  m.seen_ptr[idx] = snap_ptr;
  m.seen_top[idx] = snap_top;
  m.seen_hist[idx] = m.s0_hist;
  m.seen_folds[idx] = m.s0_folds;
  m.predicted[idx] = false;
  m.blocks[idx] = Block();
  m.awaiting_s1.push_back(idx);
  m.written_since_redirect = true;
  m.write_ptr = (m.write_ptr + 1) % m.depth;
  m.inflight++;

  // close the measure of the taken block before, then start this one clean
  cycle_state(m, cycle).s0_bank = bank_of(start);
  if (m.interval_open)
    check(cycle, idx, start, "s0_start after a taken block", m.taken[m.open_idx].target, start & kVaMask);
  close_interval(m, false);
  m.taken[idx] = TakenRecord();
}

void train(uint64_t cycle, unsigned idx, uint64_t start) {
  Model &m = model();
  settle_hold(m, cycle);
  if (m.released.empty()) {
    fail(cycle, idx, start, "training step", "released entry", "entry " + std::to_string(idx) + " not released");
    return;
  }
  Block b = m.released.front();
  m.released.pop_front();
  if (!check(cycle, idx, b.start, "tr_idx", b.idx, idx)) return;
  check(cycle, idx, b.start, "tr_entry.start", b.start, start & kVaMask);

  PendingWrite w;
  w.land = cycle + 2;
  if (!m.writes.empty()) w.land = std::max(w.land, m.writes.back().land + 1);
  w.first_land = w.land;
  w.idx = idx;
  w.start = b.start;
  w.t = train_block(b, m.tables);
  if (m.trap_watch[idx] >= 0) {
    unsigned kind = unsigned(m.trap_watch[idx]);
    m.traps.reached[kind]++;
    if (w.t.btb_we || w.t.bim.we || !w.t.tage.empty() || w.t.ind.we) m.traps.writing[kind]++;
  }
  m.trap_watch[idx] = -1;
  w.context = describe(b.pred, b.meta);
  if (b.has_redirect)
    w.context += " | redirect cause " + std::to_string(b.redirect.cause) + " offset " + std::to_string(b.redirect.offset) +
                 " include " + std::to_string(b.redirect.include) + " kind " + std::to_string(b.redirect.kind) +
                 " taken " + std::to_string(b.redirect.taken);
  if (!w.t.spec_error.empty()) fail(cycle, idx, b.start, "model", "defined counter", w.t.spec_error + " (spec gap)");
  if (!w.t.btb_we && !w.t.bim.we) m.stats.silent_trainings++;
  m.stats.allocations += w.t.allocations;
  m.stats.decrements += w.t.decrements;
  m.writes.push_back(w);
  m.trained = b;
  m.have_trained = true;
  m.stats.trainings++;
}

void btb_write(uint64_t cycle, const BtbWrite &seen) {
  Model &m = model();
  settle_hold(m, cycle);
  if (trace_writes())
    printf("pred_trace: cycle %" PRIu64 " btb write set %u way %u tag 0x%x ft %u slot0 %u/%u/%u slot1 %u/%u/%u\n", cycle,
           seen.set, seen.way, seen.entry.tag, seen.entry.ft, seen.entry.slot[0].valid, seen.entry.slot[0].kind,
           seen.entry.slot[0].end, seen.entry.slot[1].valid, seen.entry.slot[1].kind, seen.entry.slot[1].end);
  for (auto &w : m.writes) {
    if (w.land != cycle) continue;
    if (!w.t.btb_we) break;
    w.btb_seen = true;
    check(cycle, w.idx, w.start, "btb_set", w.t.btb.set, seen.set);
    check(cycle, w.idx, w.start, "btb_way", w.t.btb.way, seen.way);
    check_entry(cycle, w.idx, w.start, "btb_entry", w.t.btb.entry, seen.entry);
    m.stats.btb_writes++;
    cycle_state(m, cycle).write_bank = int(seen.set & 3);
    cycle_state(m, cycle).replay_bank = int(seen.set & 3);
    return;
  }
  unexpected_write(m, cycle, "btb_we", "write to set " + std::to_string(seen.set) + " way " + std::to_string(seen.way));
}

void bim_write(uint64_t cycle, const BimWrite &seen) {
  Model &m = model();
  settle_hold(m, cycle);
  for (auto &w : m.writes) {
    if (w.land != cycle) continue;
    if (!w.t.bim.we) break;
    w.bim_seen = true;
    check(cycle, w.idx, w.start, "bim_we", w.t.bim.we, seen.we);
    check(cycle, w.idx, w.start, "bim_idx", w.t.bim.index, seen.index);
    for (unsigned q = 0; q < 2; q++)
      if (w.t.bim.we >> q & 1)
        check(cycle, w.idx, w.start, "bim_ctr" + std::to_string(q), w.t.bim.ctr[q], seen.ctr[q]);
    m.stats.bim_writes++;
    cycle_state(m, cycle).write_bank = int(seen.index & 3);
    return;
  }
  unexpected_write(m, cycle, "bim_we", "write mask " + std::to_string(seen.we) + " index " + std::to_string(seen.index));
}

void tage_write(uint64_t cycle, const TageWrite &seen) {
  Model &m = model();
  settle_hold(m, cycle);
  if (trace_writes())
    printf("pred_trace: cycle %" PRIu64 " tage write table %u slot %u idx %u tag %u ctr %u u %u\n", cycle, seen.table,
           seen.slot, seen.index, seen.entry.tag, seen.entry.ctr, seen.entry.u);
  std::string where = "table " + std::to_string(seen.table) + " slot " + std::to_string(seen.slot);
  for (auto &w : m.writes) {
    if (w.land != cycle) continue;
    m.context = w.context;
    for (unsigned k = 0; k < w.t.tage.size(); k++) {
      const TageWrite &x = w.t.tage[k];
      if (x.table != seen.table || x.slot != seen.slot) continue;
      w.tage_seen |= 1u << k;
      std::string name = "tage_entry[" + std::to_string(x.table) + "][" + std::to_string(x.slot) + "]";
      check(cycle, w.idx, w.start, "tage_idx[" + std::to_string(x.table) + "]", x.index, seen.index);
      check(cycle, w.idx, w.start, name + ".tag", x.entry.tag, seen.entry.tag);
      check(cycle, w.idx, w.start, name + ".ctr", x.entry.ctr, seen.entry.ctr);
      check(cycle, w.idx, w.start, name + ".u", x.entry.u, seen.entry.u);
      m.stats.tage_writes++;
      cycle_state(m, cycle).write_bank = int(seen.index & 3);
      m.context.clear();
      return;
    }
    fail(cycle, w.idx, w.start, "tage_we", "no write to " + where, "write at index " + std::to_string(seen.index));
    return;
  }
  unexpected_write(m, cycle, "tage_we", where + " index " + std::to_string(seen.index));
}

void ind_write(uint64_t cycle, const IndWrite &seen) {
  Model &m = model();
  settle_hold(m, cycle);
  if (trace_writes())
    printf("pred_trace: cycle %" PRIu64 " indirect write idx %u tag %u target 0x%" PRIx64 "\n", cycle, seen.index,
           seen.entry.tag, seen.entry.target);
  for (auto &w : m.writes) {
    if (w.land != cycle) continue;
    if (!w.t.ind.we) break;
    w.ind_seen = true;
    check(cycle, w.idx, w.start, "ind_idx", w.t.ind.index, seen.index);
    check(cycle, w.idx, w.start, "ind_entry.tag", w.t.ind.entry.tag, seen.entry.tag);
    check(cycle, w.idx, w.start, "ind_entry.target", w.t.ind.entry.target & kVaMask, seen.entry.target & kVaMask);
    m.stats.ind_writes++;
    cycle_state(m, cycle).write_bank = int(seen.index & 3);
    cycle_state(m, cycle).replay_bank = int(seen.index & 3);
    return;
  }
  unexpected_write(m, cycle, "ind_we", "write at index " + std::to_string(seen.index));
}

void successor_observed() { model().bubbles.successor_observed = true; }

void successor_hit(uint64_t cycle) {
  (void)cycle;
  model().bubbles.successor_hits++;
}

void cycle_end(uint64_t cycle) {
  Model &m = model();

  settle_hold(m, cycle);
  classify_cycle(m, cycle);

  // block-start trap: training has caught up when the named entry is all that is left to train
  if (m.trap_open && cycle == m.trap_cycle) {
    m.trap_caught_up = m.released.size() == 1 && m.released.front().idx == m.trap_idx;
    if (m.trap_caught_up) m.traps.caught_up[m.trap_kind]++;
  } else if (m.trap_open && cycle > m.trap_cycle) {
    m.trap_open = false;
  }

  for (auto &w : m.writes) {
    if (w.land != cycle) continue;
    m.context = w.context;
    if (w.t.btb_we && !w.btb_seen)
      fail(cycle, w.idx, w.start, "btb_we", "write to set " + std::to_string(w.t.btb.set) + " way " +
                                                std::to_string(w.t.btb.way), "no write");
    if (w.t.bim.we && !w.bim_seen)
      fail(cycle, w.idx, w.start, "bim_we", "write mask " + std::to_string(w.t.bim.we), "no write");
    for (unsigned k = 0; k < w.t.tage.size(); k++)
      if (!(w.tage_seen >> k & 1))
        fail(cycle, w.idx, w.start,
             "tage_we[" + std::to_string(w.t.tage[k].table) + "][" + std::to_string(w.t.tage[k].slot) + "]",
             "write at index " + std::to_string(w.t.tage[k].index), "no write");
    if (w.t.ind.we && !w.ind_seen)
      fail(cycle, w.idx, w.start, "ind_we", "write at index " + std::to_string(w.t.ind.index), "no write");
    m.context.clear();
  }

  // the writes of this cycle stay pending, because a lookup launched beside them reads the arrays from before
  if (cycle >= 1) apply_landed(m, cycle - 1);
}

// a preview may look ahead, so only a preview of the hold cycle itself decides the hold
bool preview_s1(uint64_t cycle, unsigned &idx, uint64_t &start, Prediction &p, Meta &meta) {
  Model &m = model();
  if (cycle == m.hold_cycle) settle_hold(m, cycle);
  if (m.awaiting_s1.empty()) return false;
  if (cycle >= 2) apply_landed(m, cycle - 2);
  idx = m.awaiting_s1.front();
  start = m.chain_known ? m.chain_start : m.seen_start[idx];
  std::string gap;
  lookup(m, start, 0, p, meta, gap);
  return true;
}

bool preview_write(uint64_t cycle, Training &t) {
  if (cycle == model().hold_cycle) settle_hold(model(), cycle);
  for (const auto &w : model().writes)
    if (w.land == cycle) {
      t = w.t;
      return true;
    }
  return false;
}

uint64_t next_start() { return model().chain_start; }

unsigned ras_pointer() { return model().ras.ptr; }

const History &history() { return model().hist; }

uint64_t ras_entry(unsigned i) { return model().ras.entry[i % kRasEntries]; }

const Block *last_trained() { return model().have_trained ? &model().trained : nullptr; }

}  // namespace pred_model

void pred_model_reset() {
  pred_model::Model &m = pred_model::model();
  pred_model::reset_control(m);
}

bool pred_model_ok() { return pred_model::model().ok; }

std::string pred_model_error() { return pred_model::model().error; }

PredictionBubbles pred_model_bubbles() { return pred_model::model().bubbles; }

BlockStartTraps pred_model_block_start_traps() { return pred_model::model().traps; }

uint64_t pred_model_decrements() { return pred_model::model().stats.decrements; }

uint64_t pred_model_repeated_repairs() { return pred_model::model().stats.repeated_repairs; }

void pred_model_stats(FILE *out) {
  const pred_model::Stats &s = pred_model::model().stats;
  fprintf(out, "pred_model: predictions checked %" PRIu64 ", snapshots checked %" PRIu64 ", redirects %" PRIu64
               "\n",
          s.predictions, s.snapshots, s.redirects);
  fprintf(out, "pred_model: training steps %" PRIu64 " (%" PRIu64 " without writes), btb writes checked %" PRIu64
               ", counter writes checked %" PRIu64 "\n",
          s.trainings, s.silent_trainings, s.btb_writes, s.bim_writes);
  fprintf(out, "pred_model: histories checked %" PRIu64 " after %" PRIu64 " repairs, tagged writes checked %" PRIu64
               ", indirect writes checked %" PRIu64 "\n",
          s.histories, s.repairs, s.tage_writes, s.ind_writes);
  fprintf(out, "pred_model: longest repair discarded %" PRIu64 " written blocks and %" PRIu64 " history bits\n",
          s.longest_discard, s.longest_history);
  fprintf(out, "pred_model: repairs followed by another redirect before any block was written %" PRIu64
               ", return-stack tops checked after a mid-run reset %" PRIu64 "\n",
          s.repeated_repairs, s.tops_after_reset);
  fprintf(out, "pred_model: tagged allocations %" PRIu64 ", mispredicts with every candidate useful %" PRIu64 "\n",
          s.allocations, s.decrements);
  fprintf(out, "pred_model: cond slots predicted %" PRIu64 " (%" PRIu64 " by a tagged table), indirect-table targets %" PRIu64
               ", TAGE_TABLES %u\n",
          s.cond_slots, s.tagged_directions, s.indirect_hits, pred_model::model().tables);
}

void pred_model_mispredicts(FILE *out, uint64_t committed) {
  const pred_model::Stats &s = pred_model::model().stats;
  auto mpki = [&](uint64_t n) { return committed ? 1000.0 * double(n) / double(committed) : 0.0; };
  uint64_t direct = s.mispredicts[pred_model::kJump] + s.mispredicts[pred_model::kCall];
  uint64_t indirect = s.mispredicts[pred_model::kInd] + s.mispredicts[pred_model::kIcall];
  fprintf(out, "  by resolved kind       cond %.3f, jump and call %.3f, ind and icall %.3f, ret %.3f, none %.3f MPKI\n",
          mpki(s.mispredicts[pred_model::kCond]), mpki(direct), mpki(indirect), mpki(s.mispredicts[pred_model::kRet]),
          mpki(s.mispredicts[pred_model::kNone]));
}

// dpi entry points for nfe_pred_monitor
extern "C" {

void nfe_pred_dpi_config(uint32_t ftq_depth, uint32_t tage_tables) { pred_model::config(ftq_depth, tage_tables); }

void nfe_pred_dpi_reset(uint64_t boot_addr) {
  pred_model::boot(boot_addr);
  pred_model_reset();
}

void nfe_pred_dpi_pipe_state(uint64_t cycle, uint8_t s0_write, uint8_t s1_override, uint8_t full) {
  pred_model::pipe_state(cycle, s0_write, s1_override, full);
}

void nfe_pred_dpi_commit(uint64_t cycle, uint32_t idx, uint8_t last) { pred_model::commit(cycle, idx, last); }

void nfe_pred_dpi_redirect(uint64_t cycle, uint32_t cause, uint32_t idx, uint32_t offset, uint64_t target,
                           uint8_t inclusive, uint32_t kind, uint8_t taken, uint8_t rvc, uint64_t br_target) {
  pred_model::Redirect r;
  r.cause = cause;
  r.idx = idx;
  r.offset = offset;
  r.target = target;
  r.include = inclusive;
  r.kind = kind;
  r.taken = taken;
  r.rvc = rvc;
  r.br_target = br_target;
  pred_model::redirect(cycle, r);
}

// history and tagged fields arrive in calls just before the s0 and s1 calls of the same cycle
static unsigned stash_hist_cnt = 0;
static bool stash_hist_taken = false;
static pred_model::TageMeta stash_tage[pred_model::kTageMaxTables];
static pred_model::IndMeta stash_ind;

// fold word: I in bits 6:0, C in 15:7, D in 23:16; drop word: 3 bits per table, lowest j first
void nfe_pred_dpi_s0_hist(uint32_t ptr, uint64_t h0, uint64_t h1, uint64_t h2, uint64_t h3, uint32_t f0, uint32_t f1,
                          uint32_t f2, uint32_t f3, uint32_t f4, uint32_t f5, uint32_t f6, uint32_t f7,
                          uint32_t ind_fold, uint32_t drop) {
  pred_model::History h;
  h.ptr = ptr;
  const uint64_t words[4] = {h0, h1, h2, h3};
  for (unsigned i = 0; i < pred_model::kHistLength; i++) h.bits[i] = words[i / 64] >> (i % 64) & 1;
  pred_model::Folds f;
  const uint32_t folds[8] = {f0, f1, f2, f3, f4, f5, f6, f7};
  for (unsigned t = 0; t < pred_model::kTageMaxTables; t++) {
    f.index[t] = folds[t] & 0x7f;
    f.tag1[t] = folds[t] >> 7 & 0x1ff;
    f.tag2[t] = folds[t] >> 16 & 0xff;
  }
  f.ind = ind_fold;
  for (unsigned t = 0; t <= pred_model::kTageMaxTables; t++) f.drop[t] = drop >> (3 * t) & 7;
  pred_model::s0_history(h, f);
}

// table word: idx in bits 8:0, tag in 17:9, then per slot from bit 18 + 15 s: v, tag (9), ctr (3), u (2)
void nfe_pred_dpi_s1_tage(uint32_t hist_cnt, uint8_t hist_taken, uint64_t t0, uint64_t t1, uint64_t t2, uint64_t t3,
                          uint64_t t4, uint64_t t5, uint64_t t6, uint64_t t7, uint32_t ind_idx, uint32_t ind_tag,
                          uint8_t ind_v, uint32_t ind_entry_tag, uint64_t ind_target) {
  stash_hist_cnt = hist_cnt;
  stash_hist_taken = hist_taken;
  const uint64_t words[8] = {t0, t1, t2, t3, t4, t5, t6, t7};
  for (unsigned t = 0; t < pred_model::kTageMaxTables; t++) {
    pred_model::TageMeta &x = stash_tage[t];
    x.index = words[t] & 0x1ff;
    x.tag = words[t] >> 9 & 0x1ff;
    for (unsigned q = 0; q < 2; q++) {
      unsigned base = 18 + 15 * q;
      x.slot[q].valid = words[t] >> base & 1;
      x.slot[q].tag = words[t] >> (base + 1) & 0x1ff;
      x.slot[q].ctr = words[t] >> (base + 10) & 7;
      x.slot[q].u = words[t] >> (base + 13) & 3;
    }
  }
  stash_ind.index = ind_idx;
  stash_ind.tag = ind_tag;
  stash_ind.entry.valid = ind_v;
  stash_ind.entry.tag = ind_entry_tag;
  stash_ind.entry.target = ind_target;
}

static pred_model::Slot make_slot(uint8_t v, uint32_t kind, uint32_t end, uint64_t target) {
  pred_model::Slot s;
  s.valid = v;
  s.kind = kind;
  s.end = end;
  s.target = target;
  return s;
}

void nfe_pred_dpi_s1(uint64_t cycle, uint32_t idx, uint32_t end, uint8_t taken, uint32_t taken_slot,
                     uint64_t target, uint8_t hit, uint8_t p0_v, uint32_t p0_kind, uint32_t p0_end,
                     uint64_t p0_target, uint8_t p1_v, uint32_t p1_kind, uint32_t p1_end, uint64_t p1_target,
                     uint32_t hit_way, uint32_t set_valid, uint32_t tag, uint32_t ft, uint8_t e0_v,
                     uint32_t e0_kind, uint32_t e0_end, uint64_t e0_target, uint8_t e1_v, uint32_t e1_kind,
                     uint32_t e1_end, uint64_t e1_target, uint32_t ctr0, uint32_t ctr1) {
  pred_model::Prediction p;
  p.end = end;
  p.taken = taken;
  p.taken_slot = taken_slot;
  p.target = target;
  p.hit = hit;
  p.slot[0] = make_slot(p0_v, p0_kind, p0_end, p0_target);
  p.slot[1] = make_slot(p1_v, p1_kind, p1_end, p1_target);
  pred_model::Meta m;
  m.hit_way = hit_way;
  m.set_valid = set_valid;
  m.entry.tag = tag;
  m.entry.ft = ft;
  m.entry.slot[0] = make_slot(e0_v, e0_kind, e0_end, e0_target);
  m.entry.slot[1] = make_slot(e1_v, e1_kind, e1_end, e1_target);
  m.ctr[0] = ctr0;
  m.ctr[1] = ctr1;
  p.hist_cnt = stash_hist_cnt;
  p.hist_taken = stash_hist_taken;
  for (unsigned t = 0; t < pred_model::kTageMaxTables; t++) m.tage[t] = stash_tage[t];
  m.ind = stash_ind;
  pred_model::s1(cycle, idx, p, m);
}

void nfe_pred_dpi_s0(uint64_t cycle, uint32_t idx, uint64_t start, uint32_t snap_ptr, uint64_t snap_top,
                     uint8_t override) {
  pred_model::s0(cycle, idx, start, snap_ptr, snap_top, override);
}

void nfe_pred_dpi_train(uint64_t cycle, uint32_t idx, uint64_t start) { pred_model::train(cycle, idx, start); }

void nfe_pred_dpi_btb_write(uint64_t cycle, uint32_t set, uint32_t way, uint32_t tag, uint32_t ft, uint8_t e0_v,
                            uint32_t e0_kind, uint32_t e0_end, uint64_t e0_target, uint8_t e1_v, uint32_t e1_kind,
                            uint32_t e1_end, uint64_t e1_target) {
  pred_model::BtbWrite w;
  w.set = set;
  w.way = way;
  w.entry.tag = tag;
  w.entry.ft = ft;
  w.entry.slot[0] = make_slot(e0_v, e0_kind, e0_end, e0_target);
  w.entry.slot[1] = make_slot(e1_v, e1_kind, e1_end, e1_target);
  pred_model::btb_write(cycle, w);
}

void nfe_pred_dpi_bim_write(uint64_t cycle, uint32_t we, uint32_t index, uint32_t ctr0, uint32_t ctr1) {
  pred_model::BimWrite w;
  w.we = we;
  w.index = index;
  w.ctr[0] = ctr0;
  w.ctr[1] = ctr1;
  pred_model::bim_write(cycle, w);
}

void nfe_pred_dpi_tage_write(uint64_t cycle, uint32_t table, uint32_t slot, uint32_t idx, uint32_t tag, uint32_t ctr,
                             uint32_t u) {
  pred_model::TageWrite w;
  w.table = table;
  w.slot = slot;
  w.index = idx;
  w.entry.valid = true;
  w.entry.tag = tag;
  w.entry.ctr = ctr;
  w.entry.u = u;
  pred_model::tage_write(cycle, w);
}

void nfe_pred_dpi_ind_write(uint64_t cycle, uint32_t idx, uint32_t tag, uint64_t target) {
  pred_model::IndWrite w;
  w.we = true;
  w.index = idx;
  w.entry.valid = true;
  w.entry.tag = tag;
  w.entry.target = target;
  pred_model::ind_write(cycle, w);
}

void nfe_pred_dpi_successor_observed() { pred_model::successor_observed(); }

void nfe_pred_dpi_successor_hit(uint64_t cycle) { pred_model::successor_hit(cycle); }

void nfe_pred_dpi_cycle_end(uint64_t cycle) { pred_model::cycle_end(cycle); }
}
