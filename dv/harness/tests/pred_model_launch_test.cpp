#include <sys/wait.h>
#include <unistd.h>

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

// a cold block at start whose jump the back end reports in cycle c + 2 is trained in c + 4, or c + 5 when
// late, and the block after it traps to trap_target in c + 5 and is trained there when train_trapped is set.
// Returns the cycle after the trap, in which the jump's writes are due, or one cycle earlier when late.
static uint64_t jump_then_trap(Bench &b, uint64_t start, uint64_t trap_target, bool late, bool train_trapped) {
  unsigned idx = b.launch();
  b.end();
  Meta meta;
  Prediction p = b.predict(meta);
  b.end();
  b.trap(idx, 0, start);
  b.end();
  Training t;
  b.train_one(t);
  b.settle();

  EXPECT(next_start() == start);
  unsigned jump = b.launch();
  b.end();
  p = b.predict(meta);
  EXPECT(!p.hit);
  b.end();
  Redirect taken;
  taken.cause = kMispredict;
  taken.offset = 2;
  taken.include = true;
  taken.kind = kJump;
  taken.taken = true;
  taken.br_target = start + 0x100;
  taken.target = start + 0x100;
  b.resolve(jump, taken);
  b.end();
  unsigned after = b.launch();
  b.end();

  commit(b.cycle, jump, true);
  b.released.push_back(jump);
  b.predict(meta);
  if (!late) {
    b.train_one(t);
    EXPECT(t.btb_we && t.btb.set == btb_set(start));
  }
  b.end();
  b.trap(after, 0, trap_target);
  if (late || train_trapped) {
    b.train_one(t);
    EXPECT(!late || (t.btb_we && t.btb.set == btb_set(start)));
  }
  b.end();
  return b.cycle;
}

// the trapped block and its successors are trained and every write lands
static void drain(Bench &b, unsigned idx) {
  b.end();
  b.trap(idx, 0, kStart);
  b.end();
  Training t;
  while (!b.released.empty()) {
    b.train_one(t);
    b.end();
  }
  b.settle();
}

// the first lookup after a redirect is launched beside the BTB write to its bank, the whole step writes one
// cycle later and the step behind it follows
static void test_redirect_lookup_takes_bank(Bench &b) {
  const uint64_t start = 0x80005040;
  uint64_t due = jump_then_trap(b, start, start, false, true);
  PredictionBubbles before = pred_model_bubbles();
  Training t;
  unsigned idx = b.launch();
  PredictionBubbles launched = pred_model_bubbles();
  EXPECT(launched.redirect_lookups == before.redirect_lookups + 1);
  EXPECT(launched.training_holds[kException] == before.training_holds[kException] + 1);
  EXPECT(!preview_write(due, t));
  EXPECT(preview_write(due + 1, t) && t.btb_we && t.btb.set == btb_set(start));
  EXPECT(preview_write(due + 2, t) && !t.btb_we && !t.bim.we && t.tage.empty() && !t.ind.we);
  b.end();

  // the lookup launched beside the write does not see it, the next one does
  Meta meta;
  Prediction p = b.predict(meta);
  EXPECT(!p.hit);
  b.end();
  b.trap(idx, 0, start);
  b.end();
  idx = b.launch();
  b.end();
  p = b.predict(meta);
  EXPECT(p.hit && p.taken && p.slot[1].kind == kJump);
  drain(b, idx);
  EXPECT(pred_model_ok());
  report_model();
}

// the first lookup after a redirect in another bank leaves the step in its cycle
static void test_redirect_lookup_other_bank(Bench &b) {
  const uint64_t start = 0x80006040;
  uint64_t due = jump_then_trap(b, start, start + 0x20, false, true);
  PredictionBubbles before = pred_model_bubbles();
  unsigned idx = b.launch();
  PredictionBubbles launched = pred_model_bubbles();
  EXPECT(launched.redirect_lookups == before.redirect_lookups + 1);
  EXPECT(launched.training_holds[kException] == before.training_holds[kException]);
  Training t;
  EXPECT(preview_write(due, t) && t.btb_we && t.btb.set == btb_set(start));
  b.end();
  Meta meta;
  b.predict(meta);
  drain(b, idx);
  EXPECT(pred_model_ok());
  report_model();
}

// a later lookup of the bank is replayed as before: s0 waits beside the write and sees it next cycle
static void test_second_lookup_replays(Bench &b) {
  const uint64_t start = 0x80007040;
  uint64_t due = jump_then_trap(b, start, start - 0x20, true, false) + 1;
  PredictionBubbles before = pred_model_bubbles();
  unsigned first = b.launch();
  b.end();
  EXPECT(b.cycle == due);
  Meta meta;
  Prediction p = b.predict(meta);
  EXPECT(!p.hit && p.target == start);
  Training t;
  EXPECT(preview_write(due, t) && t.btb_we);
  b.observe = true;
  b.end();
  b.observe = false;
  PredictionBubbles replayed = pred_model_bubbles();
  EXPECT(replayed.replays == before.replays + 1);
  EXPECT(replayed.training_holds[kException] == before.training_holds[kException]);
  b.launch();
  b.end();
  p = b.predict(meta);
  EXPECT(p.hit && p.taken);
  drain(b, first);
  EXPECT(pred_model_ok());
  report_model();
}

// training is held whether or not s0 writes the target in that cycle, and a later lookup of the bank
// meets the held write under the replay rule
static void test_hold_without_launch(Bench &b) {
  const uint64_t start = 0x8000a040;
  uint64_t due = jump_then_trap(b, start, start, false, true);
  PredictionBubbles before = pred_model_bubbles();
  Training t;
  b.observe = true;
  b.end();
  EXPECT(pred_model_bubbles().training_holds[kException] == before.training_holds[kException] + 1);
  EXPECT(preview_write(due + 1, t) && t.btb_we);
  b.end();
  b.observe = false;
  EXPECT(pred_model_bubbles().replays == before.replays + 1);
  unsigned idx = b.launch();
  b.end();
  Meta meta;
  Prediction p = b.predict(meta);
  EXPECT(p.hit && p.taken);
  drain(b, idx);
  EXPECT(pred_model_ok());
  report_model();
}

// a held step is held again by a second redirect to its bank in the cycle it now writes
static void test_held_twice(Bench &b) {
  const uint64_t start = 0x8000b040;
  uint64_t due = jump_then_trap(b, start, start, false, false);
  PredictionBubbles before = pred_model_bubbles();
  unsigned trapped = b.released.back();
  Redirect r;
  r.cause = kInterrupt;
  r.idx = trapped;
  r.offset = 0;
  r.target = start;
  redirect(b.cycle, r);
  b.next_idx = (trapped + 1) % kDepth;
  Training t;
  EXPECT(!preview_write(due, t));
  b.end();
  unsigned idx = b.launch();
  PredictionBubbles held = pred_model_bubbles();
  EXPECT(held.redirect_lookups == before.redirect_lookups + 2);
  EXPECT(held.training_holds[kException] == before.training_holds[kException] + 1);
  EXPECT(held.training_holds[kInterrupt] == before.training_holds[kInterrupt] + 1);
  EXPECT(!preview_write(due + 1, t) && preview_write(due + 2, t) && t.btb_we && t.btb.set == btb_set(start));
  b.end();
  Meta meta;
  Prediction p = b.predict(meta);
  EXPECT(!p.hit);
  drain(b, idx);
  EXPECT(pred_model_ok());
  report_model();
}

// a design that replays the first lookup after a redirect instead
static void replay_after_redirect(Bench &b) {
  uint64_t due = jump_then_trap(b, 0x80008040, 0x80008040, false, true);
  Training t;
  EXPECT(!preview_write(due, t));
  EXPECT(preview_write(due + 1, t) && t.btb_we);
  btb_write(due, t.btb);
  b.observe = true;
  b.end();
}

// a design that launches that lookup but writes in the same cycle
static void write_beside_redirect_lookup(Bench &b) {
  uint64_t due = jump_then_trap(b, 0x80009040, 0x80009040, false, true);
  b.launch();
  Training t;
  EXPECT(!preview_write(due, t));
  EXPECT(preview_write(due + 1, t) && t.btb_we);
  btb_write(due, t.btb);
}

// runs a scenario that must end in a model failure in a copy of this process, so the model stays usable
static void expect_failure(Bench &b, void (*scenario)(Bench &)) {
  fflush(stdout);
  pid_t pid = fork();
  if (pid == 0) {
    scenario(b);
    if (!pred_model_ok()) printf("expected mismatch: %s\n", pred_model_error().c_str());
    fflush(stdout);
    _exit(!pred_model_ok() && !failures ? 0 : 1);
  }
  int status = 0;
  EXPECT(pid > 0 && waitpid(pid, &status, 0) == pid && WIFEXITED(status) && WEXITSTATUS(status) == 0);
}

// s0 waiting beside a BTB write to the bank of its block is a replay, and the block sees the entry next cycle.
// Waiting beside a counter or tagged write is a failure.
static void test_btb_write_replays(Bench &b) {
  const uint64_t other = kStart + 0x400;
  EXPECT(btb_set(other) % 4 == btb_set(kStart) % 4);
  PredictionBubbles initial = pred_model_bubbles();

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
  EXPECT(before.replay_writes == initial.replay_writes);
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
  test_redirect_lookup_takes_bank(b);
  test_redirect_lookup_other_bank(b);
  test_second_lookup_replays(b);
  test_hold_without_launch(b);
  test_held_twice(b);
  expect_failure(b, replay_after_redirect);
  expect_failure(b, write_beside_redirect_lookup);
  test_btb_write_replays(b);
  pred_model_stats(stdout);
  PredictionBubbles s = pred_model_bubbles();
  printf("replays %llu of %llu BTB and indirect write cycles, %llu s0 idle cycles without a cause, %llu lookups "
         "read before a write of their launch cycle\n",
         (unsigned long long)s.replays, (unsigned long long)s.replay_writes, (unsigned long long)s.idle_without_cause,
         (unsigned long long)s.read_old_lookups);
  printf("lookups after a redirect %llu, %llu of them held training for a BTB write to their bank\n",
         (unsigned long long)s.redirect_lookups,
         (unsigned long long)(s.training_holds[kException] + s.training_holds[kInterrupt]));
  printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
