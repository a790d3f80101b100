#include <cstdio>
#include <deque>

#include "pred_model.h"

using namespace pred_model;

static int failures = 0;

#define EXPECT(cond)                                         \
  do {                                                       \
    if (!(cond)) {                                           \
      printf("FAIL %s:%d: %s\n", __FILE__, __LINE__, #cond); \
      failures++;                                            \
    }                                                        \
  } while (0)

namespace {

const uint64_t kStart = 0x80003000;
const unsigned kDepth = 48;

bool has_tage(const Training &t, unsigned table, unsigned index) {
  for (const TageWrite &w : t.tage)
    if (w.table == table && w.index == index) return true;
  return false;
}

// drives the model in the order the monitor calls it, with the design's values taken from the model. Cycles
// without an s0 write report their pipeline flags only when observe is set, because the bench leaves s0 idle
// where a design would launch.
struct Bench {
  uint64_t cycle = 0;
  unsigned next_idx = 0;
  bool s0_write = false;
  bool observe = false;
  std::deque<unsigned> released;
  uint64_t starts[kDepth] = {};

  void end() {
    if (!s0_write && observe) pipe_state(cycle, false, false, false);
    Training t;
    if (preview_write(cycle, t)) {
      if (t.btb_we) btb_write(cycle, t.btb);
      if (t.bim.we) bim_write(cycle, t.bim);
      for (const TageWrite &w : t.tage) tage_write(cycle, w);
      if (t.ind.we) ind_write(cycle, t.ind);
    }
    cycle_end(cycle++);
    s0_write = false;
  }

  unsigned launch() {
    s0_write = true;
    pipe_state(cycle, true, false, false);
    unsigned idx = next_idx;
    starts[idx] = next_start();
    s0_history(history(), folds_of(history(), 6));
    s0(cycle, idx, next_start(), ras_pointer(), ras_entry(ras_pointer()), false);
    next_idx = (next_idx + 1) % kDepth;
    return idx;
  }

  Prediction predict(Meta &meta) {
    unsigned idx;
    uint64_t start;
    Prediction p;
    if (preview_s1(cycle, idx, start, p, meta)) s1(cycle, idx, p, meta);
    return p;
  }

  void resolve(unsigned idx, const Redirect &given) {
    Redirect r = given;
    r.idx = idx;
    redirect(cycle, r);
    next_idx = (idx + 1) % kDepth;
  }

  void trap(unsigned idx, unsigned offset, uint64_t target) {
    Redirect r;
    r.cause = kException;
    r.offset = offset;
    r.target = target;
    resolve(idx, r);
    released.push_back(idx);
  }

  // one training step, the writes of which land two cycles later
  void train_one(Training &t) {
    unsigned idx = released.front();
    released.pop_front();
    train(cycle, idx, last_start(idx));
    EXPECT(preview_write(cycle + 2, t));
  }

  uint64_t last_start(unsigned idx) { return starts[idx]; }

  // the loop block after its final prediction. A taken prediction is corrected by a mispredict and the
  // block after it traps back to the loop start, a not-taken one traps at parcel 3.
  void close(unsigned idx, const Prediction &p) {
    if (p.taken) {
      Redirect r;
      r.cause = kMispredict;
      r.offset = 1;
      r.include = true;
      r.kind = kCond;
      r.taken = false;
      r.br_target = kStart;
      r.target = kStart + 6;
      resolve(idx, r);
      end();
      unsigned after = launch();
      end();
      Meta ignored;
      predict(ignored);
      end();
      trap(after, 0, kStart);
      released.push_front(idx);
    } else {
      trap(idx, 3, kStart);
    }
    end();
  }

  // training of the loop block, then of the trapped block after it, which writes nothing
  uint64_t train_loop_block(Training &t) {
    uint64_t step = cycle;
    train_one(t);
    if (!released.empty()) {
      end();
      Training rest;
      train_one(rest);
      EXPECT(!rest.btb_we && !rest.bim.we && rest.tage.empty() && !rest.ind.we);
    }
    return step;
  }

  // one pass of the loop block, whose cond branch at parcels 1 and 2 is never taken. Returns the cycle of
  // its training step.
  uint64_t pass(Prediction &p, Meta &meta, Training &t) {
    unsigned idx = launch();
    end();
    p = predict(meta);
    end();
    close(idx, p);
    return train_loop_block(t);
  }

  // let every write land before the next launch
  void settle() {
    end();
    end();
    end();
  }
};

Redirect taken_cond() {
  Redirect r;
  r.cause = kMispredict;
  r.offset = 1;
  r.include = true;
  r.kind = kCond;
  r.taken = true;
  r.br_target = kStart;
  r.target = kStart;
  return r;
}

// a cold block whose redirect writes a new BTB entry
Training install(Bench &b, uint64_t start, const Redirect &outcome) {
  EXPECT(next_start() == start);
  unsigned idx = b.launch();
  b.end();
  Meta meta;
  Prediction p = b.predict(meta);
  EXPECT(!p.hit);
  b.end();
  b.resolve(idx, outcome);
  b.end();
  commit(b.cycle, idx, true);
  b.released.push_back(idx);
  Training t;
  b.train_one(t);
  return t;
}

// launch the loop block in the landing cycle of the step taken in cycle step
unsigned launch_at_landing(Bench &b, uint64_t step) {
  while (b.cycle < step + 2) b.end();
  return b.launch();
}

// the loop block of a lookup launched in the landing cycle closes, and every write lands
void finish(Bench &b, unsigned idx, const Prediction &p) {
  b.end();
  b.close(idx, p);
  Training t;
  b.train_loop_block(t);
  b.settle();
}

void report_model() {
  if (!pred_model_ok()) printf("model: %s\n", pred_model_error().c_str());
}

}  // namespace

// a lookup launched in the cycle of a counter write to its row reads the counter from before the write
static void test_bimodal_write_in_launch_cycle(Bench &b) {
  Training t = install(b, kStart, taken_cond());
  EXPECT(t.btb_we && t.bim.we == 1 && t.bim.ctr[0] == 2);
  b.settle();

  // passes until a step writes the counter of the loop block and nothing else
  Prediction p;
  Meta meta;
  uint64_t step = 0;
  bool found = false;
  for (unsigned n = 0; n < 8 && !found; n++) {
    step = b.pass(p, meta, t);
    found = t.bim.we == 1 && t.bim.index == bim_index(kStart) && !t.btb_we && t.tage.empty() && !t.ind.we;
    if (!found) b.settle();
  }
  EXPECT(found);
  if (!found) return;
  unsigned before = meta.ctr[0];
  unsigned after = t.bim.ctr[0];
  EXPECT(before != after);

  PredictionBubbles quiet = pred_model_bubbles();
  unsigned idx = launch_at_landing(b, step);
  b.end();
  p = b.predict(meta);
  EXPECT(p.hit && meta.ctr_known[0] && meta.ctr[0] == before);
  PredictionBubbles launched = pred_model_bubbles();
  EXPECT(launched.read_old_lookups == quiet.read_old_lookups + 1);
  EXPECT(launched.same_bank_launches == quiet.same_bank_launches);
  finish(b, idx, p);

  // one cycle later the write is seen
  b.pass(p, meta, t);
  EXPECT(meta.ctr[0] == after);
  b.settle();
  EXPECT(pred_model_ok());
  report_model();
}

// the same for a tagged entry: the lookup reads the row of table 0 that the step of its launch cycle writes
static void test_tagged_write_in_launch_cycle(Bench &b) {
  Prediction p;
  Meta meta;
  Training t;

  // not-taken passes clear the history bits that table 0 reads
  for (unsigned n = 0; n < 8; n++) {
    b.pass(p, meta, t);
    b.settle();
  }
  EXPECT(folds_of(history(), 6).index[0] == 0);

  // a taken outcome against a not-taken prediction allocates in table 0 at the row of that history
  unsigned idx = b.launch();
  b.end();
  p = b.predict(meta);
  EXPECT(p.hit && !p.taken);
  b.end();
  b.resolve(idx, taken_cond());
  b.end();
  commit(b.cycle, idx, true);
  b.released.push_back(idx);
  b.train_one(t);
  EXPECT(has_tage(t, 0, meta.tage[0].index));
  b.settle();

  // passes until table 0 provides the direction and the step writes that row, whose index the next
  // lookup repeats because its history differs only by bits beyond table 0
  uint64_t step = 0;
  bool found = false;
  for (unsigned n = 0; n < 40 && !found; n++) {
    step = b.pass(p, meta, t);
    Folds f = folds_of(history(), 6);
    unsigned row = tage_index(kStart, f.index[0]);
    found = tage_direction(meta, 6, 0).provider == 0 && has_tage(t, 0, row) && !t.btb_we && !t.ind.we;
    if (!found) b.settle();
  }
  EXPECT(found);
  if (!found) return;
  TageEntry before = meta.tage[0].slot[0];
  TageEntry after;
  for (const TageWrite &w : t.tage)
    if (w.table == 0 && w.slot == 0) after = w.entry;
  EXPECT(before.ctr != after.ctr || before.u != after.u);

  PredictionBubbles quiet = pred_model_bubbles();
  idx = launch_at_landing(b, step);
  b.end();
  p = b.predict(meta);
  const TageEntry &read = meta.tage[0].slot[0];
  EXPECT(read.valid && read.tag == before.tag && read.ctr == before.ctr && read.u == before.u);
  EXPECT(pred_model_bubbles().read_old_lookups > quiet.read_old_lookups);
  EXPECT(pred_model_bubbles().same_bank_launches == quiet.same_bank_launches);
  finish(b, idx, p);

  b.pass(p, meta, t);
  EXPECT(meta.tage[0].slot[0].ctr == after.ctr && meta.tage[0].slot[0].u == after.u);
  b.settle();
  EXPECT(pred_model_ok());
  report_model();
}

// s0 waiting beside a BTB write to the bank of its block is a replay, and the block sees the entry next cycle.
// Waiting beside a counter or tagged write is a failure.
static void test_btb_write_replays(Bench &b) {
  const uint64_t other = kStart + 0x400;
  EXPECT(btb_set(other) % 4 == btb_set(kStart) % 4);

  // a trap moves the chain to a cold block in the same bank, which finds a jump
  unsigned idx = b.launch();
  b.end();
  Meta meta;
  Prediction p = b.predict(meta);
  b.end();
  b.trap(idx, 3, other);
  b.end();
  Training t;
  b.train_one(t);
  b.settle();
  Redirect jump;
  jump.cause = kMispredict;
  jump.offset = 4;
  jump.include = true;
  jump.kind = kJump;
  jump.taken = true;
  jump.br_target = other;
  jump.target = other;
  uint64_t step = b.cycle + 3;
  t = install(b, other, jump);
  EXPECT(b.cycle == step);
  EXPECT(t.btb_we && t.btb.set == btb_set(other) && t.bim.we == 0);

  PredictionBubbles before = pred_model_bubbles();
  EXPECT(before.replay_writes == 1);
  b.observe = true;
  while (b.cycle < step + 2) b.end();
  b.end();
  b.observe = false;
  PredictionBubbles replayed = pred_model_bubbles();
  EXPECT(replayed.replays == before.replays + 1);
  EXPECT(replayed.replay_writes == before.replay_writes + 1);
  EXPECT(replayed.idle_without_cause == before.idle_without_cause + 2);

  idx = b.launch();
  b.end();
  p = b.predict(meta);
  EXPECT(p.hit && p.taken && meta.entry.slot[1].valid && meta.entry.slot[1].kind == kJump);
  EXPECT(pred_model_ok());
  report_model();

  // back to the loop block, whose steps write counters or tagged entries only
  b.end();
  b.trap(idx, 0, kStart);
  b.end();
  b.train_one(t);
  b.settle();
  bool found = false;
  for (unsigned n = 0; n < 8 && !found; n++) {
    step = b.pass(p, meta, t);
    found = (t.bim.we || !t.tage.empty()) && !t.btb_we && !t.ind.we;
    if (!found) b.settle();
  }
  EXPECT(found);
  if (!found) return;

  // s0 waiting beside such a write to the bank of its block is reported
  b.observe = true;
  while (b.cycle < step + 2) b.end();
  EXPECT(pred_model_ok());
  b.end();
  EXPECT(!pred_model_ok());
  printf("expected mismatch: %s\n", pred_model_error().c_str());
}

int main() {
  config(kDepth, 6);
  boot(kStart);
  pred_model_reset();
  Bench b;
  test_bimodal_write_in_launch_cycle(b);
  test_tagged_write_in_launch_cycle(b);
  test_btb_write_replays(b);
  pred_model_stats(stdout);
  PredictionBubbles s = pred_model_bubbles();
  printf("replays %llu of %llu BTB and indirect write cycles, %llu s0 idle cycles without a cause, %llu lookups "
         "read before a write of their launch cycle\n",
         (unsigned long long)s.replays, (unsigned long long)s.replay_writes, (unsigned long long)s.idle_without_cause,
         (unsigned long long)s.read_old_lookups);
  printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
