#include <cstdio>
#include <algorithm>
#include <cstdlib>

#include "pred_model.h"

using namespace pred_model;

static int failures = 0;

#define EXPECT(cond)                                                    \
  do {                                                                  \
    if (!(cond)) {                                                      \
      printf("FAIL %s:%d: %s\n", __FILE__, __LINE__, #cond);            \
      failures++;                                                       \
    }                                                                   \
  } while (0)

static Slot slot(unsigned kind, unsigned end, uint64_t target) {
  Slot s;
  s.valid = true;
  s.kind = kind;
  s.end = end;
  s.target = target;
  return s;
}

static Block miss_block(uint64_t start) {
  Block b;
  b.start = start;
  b.limit = block_limit(start);
  b.pred.hit = false;
  b.pred.end = b.limit - 1;
  b.pred.target = start + 2 * b.limit;
  return b;
}

static Block hit_block(uint64_t start, const Entry &e, unsigned ctr0, unsigned ctr1) {
  Block b;
  b.start = start;
  b.limit = block_limit(start);
  b.pred.hit = true;
  b.meta.hit_way = 2;
  b.meta.set_valid = 0xf;
  b.meta.entry = e;
  b.meta.ctr[0] = ctr0;
  b.meta.ctr[1] = ctr1;
  b.meta.ctr_known[0] = b.meta.ctr_known[1] = true;
  unsigned fall = std::min(e.ft, b.limit);
  for (int i = 0; i < 2; i++) {
    b.pred.slot[i] = e.slot[i];
    b.pred.slot[i].valid = e.slot[i].valid && e.slot[i].end < fall;
  }
  b.pred.end = fall - 1;
  b.pred.target = start + 2 * fall;
  return b;
}

static void mispredict(Block &b, unsigned offset, unsigned kind, bool taken, bool rvc, uint64_t br_target) {
  b.has_redirect = true;
  b.redirect.cause = kMispredict;
  b.redirect.offset = offset;
  b.redirect.include = true;
  b.redirect.kind = kind;
  b.redirect.taken = taken;
  b.redirect.rvc = rvc;
  b.redirect.br_target = br_target;
  b.redirect.target = taken ? br_target : b.start + 2 * offset + (rvc ? 2 : 4);
}

static void test_limits() {
  EXPECT(block_limit(0x80000000) == 16);
  EXPECT(block_limit(0x80000fe4) == 14);
  EXPECT(block_limit(0x80000ffe) == 1);
  EXPECT(btb_set(0x80000100) == 0x08);
  EXPECT(btb_tag(0x80000100) == 0);
  EXPECT(btb_tag(0x80123800) == 0x240);
  EXPECT(btb_set(0x80000106) == (0x08 ^ (3 << 6)));
  EXPECT(bim_index(0x80000106) == (0x08 ^ (3 << 8)));
  EXPECT(bim_index(0x80001ffe) == 0xfff);
}

// taken cond branch at parcel 4 on a miss is placed in slot 0 of way 0
static void test_allocate_cond() {
  Block b = miss_block(0x80000100);
  mispredict(b, 4, kCond, true, false, 0x80000040);
  Training t = train_block(b);
  EXPECT(t.btb_we);
  EXPECT(t.btb.set == 0x08);
  EXPECT(t.btb.way == 0);
  EXPECT(t.btb.entry.tag == 0);
  EXPECT(t.btb.entry.ft == 16);
  EXPECT(t.btb.entry.slot[0].valid && t.btb.entry.slot[0].kind == kCond);
  EXPECT(t.btb.entry.slot[0].end == 5 && t.btb.entry.slot[0].target == 0x80000040);
  EXPECT(!t.btb.entry.slot[1].valid);
  EXPECT(t.bim.we == 1 && t.bim.ctr[0] == 2 && t.bim.index == 0x08);

  // a not-taken cond branch on a miss inserts nothing and writes nothing
  Block n = miss_block(0x80000100);
  mispredict(n, 4, kCond, false, false, 0x80000040);
  Training u = train_block(n);
  EXPECT(!u.btb_we && u.bim.we == 0);

  // every way valid: the way comes from S[16:15]
  Block f = miss_block(0x80019900);
  f.meta.set_valid = 0xf;
  mispredict(f, 0, kJump, true, true, 0x80000000);
  Training v = train_block(f);
  EXPECT(v.btb_we && v.btb.way == 3 && v.btb.entry.slot[1].valid && !v.btb.entry.slot[0].valid);
  EXPECT(v.bim.we == 0);
}

// three candidates: the old slot with the largest end is dropped
static void test_insert_three() {
  Entry e;
  e.tag = btb_tag(0x80000200);
  e.ft = 16;
  e.slot[0] = slot(kCond, 3, 0x80000400);
  e.slot[1] = slot(kCond, 9, 0x80000500);
  Block b = hit_block(0x80000200, e, 2, 3);
  mispredict(b, 6, kCond, true, true, 0x80000600);
  Training t = train_block(b);
  EXPECT(t.btb_we && t.btb.way == 2);
  EXPECT(t.btb.entry.slot[0].valid && t.btb.entry.slot[0].end == 3 && t.btb.entry.slot[0].target == 0x80000400);
  EXPECT(t.btb.entry.slot[1].valid && t.btb.entry.slot[1].end == 6 && t.btb.entry.slot[1].kind == kCond);
  EXPECT(t.btb.entry.slot[1].target == 0x80000600);

  // slot 0 executed not taken moves 2 to 1, the new slot 1 starts at 2
  EXPECT(t.bim.we == 3 && t.bim.ctr[0] == 1 && t.bim.ctr[1] == 2);

  // a call ahead of both: it goes to slot 1 and the cond behind it is dropped
  Entry g;
  g.tag = btb_tag(0x80000200);
  g.ft = 16;
  g.slot[0] = slot(kCond, 3, 0x80000400);
  g.slot[1] = slot(kJump, 9, 0x80000500);
  Block c = hit_block(0x80000200, g, 1, 0);
  mispredict(c, 0, kCall, true, false, 0x80002000);
  Training u = train_block(c);
  EXPECT(u.btb_we);
  EXPECT(!u.btb.entry.slot[0].valid);
  EXPECT(u.btb.entry.slot[1].valid && u.btb.entry.slot[1].kind == kCall && u.btb.entry.slot[1].end == 1);
  EXPECT(u.bim.we == 0);

  // slot 0 moved to slot 1 keeps its counter and is always written
  Entry h;
  h.tag = btb_tag(0x80000200);
  h.ft = 16;
  h.slot[0] = slot(kCond, 9, 0x80000400);
  Block d = hit_block(0x80000200, h, 1, 0);
  d.meta.ctr_known[1] = false;
  mispredict(d, 2, kCond, true, false, 0x80000700);
  Training v = train_block(d);
  EXPECT(v.btb_we && v.btb.entry.slot[0].end == 3 && v.btb.entry.slot[1].end == 9);
  EXPECT(v.bim.we == 3 && v.bim.ctr[0] == 2 && v.bim.ctr[1] == 1);
  EXPECT(v.spec_error.empty());
}

// a 32-bit branch at parcel 15 crosses the block limit: ft moves to 15
static void test_ft_crossing() {
  Entry e;
  e.tag = btb_tag(0x80000000);
  e.ft = 16;
  e.slot[0] = slot(kCond, 2, 0x80000100);
  Block b = hit_block(0x80000000, e, 1, 0);
  mispredict(b, 15, kCond, true, false, 0x80000080);
  Training t = train_block(b);
  EXPECT(t.btb_we && t.btb.entry.ft == 15);
  EXPECT(t.btb.entry.slot[0].valid && t.btb.entry.slot[0].end == 2);
  EXPECT(!t.btb.entry.slot[1].valid);
  EXPECT(t.bim.we == 1 && t.bim.ctr[0] == 0);

  // on a miss the same branch writes nothing
  Block m = miss_block(0x80000000);
  mispredict(m, 15, kJump, true, false, 0x80000080);
  Training u = train_block(m);
  EXPECT(!u.btb_we && u.bim.we == 0);

  // a later insertion past the fall-through point resets ft to 16
  Entry f = t.btb.entry;
  f.ft = 5;
  f.slot[0] = slot(kCond, 2, 0x80000100);
  Block c = hit_block(0x80000000, f, 2, 0);
  mispredict(c, 4, kJump, true, false, 0x80000300);
  Training v = train_block(c);
  EXPECT(v.btb_we && v.btb.entry.ft == 16 && v.btb.entry.slot[1].end == 5 && v.btb.entry.slot[1].kind == kJump);
}

// a branch straddling the page end is never trained
static void test_page_crossing() {
  Block b = miss_block(0x80000fe4);
  EXPECT(b.limit == 14);
  mispredict(b, 13, kCond, true, false, 0x80000000);
  Training t = train_block(b);
  EXPECT(!t.btb_we && t.bim.we == 0);

  Entry e;
  e.tag = btb_tag(0x80000fe4);
  e.ft = 16;
  e.slot[0] = slot(kCond, 3, 0x80000000);
  Block h = hit_block(0x80000fe4, e, 3, 0);
  mispredict(h, 13, kJump, true, false, 0x80000000);
  Training u = train_block(h);
  EXPECT(!u.btb_we);
  EXPECT(u.bim.we == 1 && u.bim.ctr[0] == 2);
}

// kind none clears the slot that ended there
static void test_clear() {
  Entry e;
  e.tag = btb_tag(0x80000040);
  e.ft = 16;
  e.slot[0] = slot(kCond, 1, 0x80000000);
  e.slot[1] = slot(kJump, 7, 0x80000000);
  Block b = hit_block(0x80000040, e, 2, 0);
  b.pred.taken = true;
  b.pred.taken_slot = 0;
  b.pred.end = 1;
  mispredict(b, 0, kNone, false, false, 0);
  Training t = train_block(b);
  EXPECT(t.btb_we && !t.btb.entry.slot[0].valid && t.btb.entry.slot[1].valid);
  EXPECT(t.bim.we == 0);

  // no redirect: the taken cond slot strengthens, nothing else is written
  Block c = hit_block(0x80000040, e, 2, 0);
  c.pred.taken = true;
  c.pred.taken_slot = 0;
  c.pred.end = 1;
  Training u = train_block(c);
  EXPECT(!u.btb_we && u.bim.we == 1 && u.bim.ctr[0] == 3);
}

// s0 write with the model's own history, and metadata with the tagged and indirect reads of a cold table
static void s0h(uint64_t cycle, unsigned idx, uint64_t start, unsigned ptr, uint64_t top) {
  s0_history(history(), folds_of(history(), 6));
  s0(cycle, idx, start, ptr, top, false);
}

static Meta cold(Meta m, uint64_t start) {
  Folds f = folds_of(history(), 6);
  for (unsigned t = 0; t < 6; t++) {
    m.tage[t].index = tage_index(start, f.index[t]);
    m.tage[t].tag = tage_tag(start, f.tag1[t], f.tag2[t]);
  }
  m.ind.index = ind_index(start, f.ind);
  m.ind.tag = ind_tag(start);
  return m;
}

// 40 nested calls wrap the 32-entry stack, a redirect repairs from the snapshot
static void test_ras_overflow() {
  const uint64_t f = 0x80001000;
  const unsigned set = btb_set(f);
  config(48);
  boot(f);
  pred_model_reset();

  uint64_t cycle = 0;
  auto end = [&]() { cycle_end(cycle++); };

  // cold miss, then the back end reports the call
  s0h(cycle, 0, f, 0, 0);
  end();
  Prediction p;
  p.end = 15;
  p.target = f + 32;
  Meta m;
  s1(cycle, 0, p, cold(m, f));
  end();
  Redirect r;
  r.cause = kMispredict;
  r.idx = 0;
  r.offset = 0;
  r.target = f;
  r.kind = kCall;
  r.taken = true;
  r.br_target = f;
  r.include = true;
  redirect(cycle, r);
  end();
  EXPECT(ras_pointer() == 1 && ras_entry(1) == f + 4);
  commit(cycle, 0, true);
  train(cycle, 0, f);
  end();
  end();
  BtbWrite w;
  w.set = set;
  w.way = 0;
  w.entry.tag = btb_tag(f);
  w.entry.ft = 16;
  w.entry.slot[1] = slot(kCall, 1, f);
  btb_write(cycle, w);
  end();
  end();
  end();

  // 40 predicted calls
  Prediction call;
  call.end = 1;
  call.taken = true;
  call.taken_slot = 1;
  call.target = f;
  call.hit = true;
  call.slot[1] = slot(kCall, 1, f);
  Meta hit;
  hit.hit_way = 0;
  hit.set_valid = 1;
  hit.entry = w.entry;
  for (unsigned n = 1; n <= 40; n++) {
    s0h(cycle, n, f, n % 32, f + 4);
    end();
    s1(cycle, n, call, cold(hit, f));
  }
  end();
  EXPECT(ras_pointer() == 41 % 32);

  // block 10 was predicted with pointer 10; its call is replayed on the repaired stack
  r.idx = 10;
  redirect(cycle, r);
  end();
  EXPECT(ras_pointer() == 11);
  s0h(cycle, 11, f, 11, f + 4);
  end();
  s1(cycle, 11, call, cold(hit, f));
  end();
  EXPECT(ras_pointer() == 12);

  // a trap at block 11 restores its snapshot without a push
  r.cause = kException;
  r.include = false;
  r.idx = 11;
  r.target = 0x80000004;
  redirect(cycle, r);
  end();
  EXPECT(ras_pointer() == 11);
  if (!pred_model_ok()) printf("model: %s\n", pred_model_error().c_str());
  EXPECT(pred_model_ok());

  // a wrong snapshot is reported
  s0h(cycle, 12, 0x80000004, 3, 0);
  end();
  Prediction miss;
  miss.end = 15;
  miss.target = 0x80000004 + 32;
  s1(cycle, 12, miss, cold(m, 0x80000004));
  EXPECT(!pred_model_ok());
  printf("expected mismatch: %s\n", pred_model_error().c_str());
}

int main() {
  test_limits();
  test_allocate_cond();
  test_insert_three();
  test_ft_crossing();
  test_page_crossing();
  test_clear();
  test_ras_overflow();
  pred_model_stats(stdout);
  printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
