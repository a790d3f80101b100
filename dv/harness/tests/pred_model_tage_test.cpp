#include <cstdio>
#include <cstdlib>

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

static Slot cond_slot(unsigned end, uint64_t target) {
  Slot s;
  s.valid = true;
  s.kind = kCond;
  s.end = end;
  s.target = target;
  return s;
}

static TageEntry tagged(unsigned tag, unsigned ctr, unsigned u) {
  TageEntry e;
  e.valid = true;
  e.tag = tag;
  e.ctr = ctr;
  e.u = u;
  return e;
}

// tagged and indirect metadata of a cold lookup with an empty history
static void cold_meta(Meta &m, uint64_t start, unsigned tables) {
  for (unsigned t = 0; t < tables; t++) {
    m.tage[t].index = tage_index(start, 0);
    m.tage[t].tag = tage_tag(start, 0, 0);
  }
  m.ind.index = ind_index(start, 0);
  m.ind.tag = ind_tag(start);
}

// a BTB hit with one cond slot at position 0, predicted as given
static Block cond_block(uint64_t start, unsigned end, unsigned bim, bool taken) {
  Block b;
  b.start = start;
  b.limit = block_limit(start);
  b.pred.hit = true;
  b.pred.slot[0] = cond_slot(end, start + 0x40);
  b.meta.entry.tag = btb_tag(start);
  b.meta.entry.ft = 16;
  b.meta.entry.slot[0] = b.pred.slot[0];
  b.meta.set_valid = 1;
  b.meta.ctr[0] = bim;
  b.meta.ctr_known[0] = b.meta.ctr_known[1] = true;
  b.pred.taken = taken;
  b.pred.end = taken ? end : 15;
  b.pred.target = taken ? start + 0x40 : start + 32;
  b.pred.hist_cnt = 1;
  b.pred.hist_taken = taken;
  cold_meta(b.meta, start, 6);
  return b;
}

static void resolve(Block &b, unsigned offset, unsigned kind, bool taken, uint64_t br_target) {
  b.has_redirect = true;
  b.redirect.cause = kMispredict;
  b.redirect.offset = offset;
  b.redirect.include = true;
  b.redirect.kind = kind;
  b.redirect.taken = taken;
  b.redirect.rvc = false;
  b.redirect.br_target = br_target;
  b.redirect.target = taken ? br_target : b.start + 2 * offset + 4;
}

static const TageWrite *find(const Training &t, unsigned table, unsigned slot) {
  for (const TageWrite &w : t.tage)
    if (w.table == table && w.slot == slot) return &w;
  return nullptr;
}

// the folded register as the direct sum, and as the shift rule of the update
static void test_fold() {
  History h;
  h.bits[0] = h.bits[3] = h.bits[7] = 1;
  EXPECT(fold(h, 8, 7) == 0x08);
  EXPECT(fold(h, 8, 9) == 0x89);
  EXPECT(fold(h, 8, 8) == 0x89);
  EXPECT(fold(h, 4, 7) == 0x09);

  // F' = rotl(F, 1) ^ b ^ (h[L-1] << (L mod W)) for every table length and width
  const unsigned lengths[] = {8, 13, 14, 16, 20, 25, 32, 45, 51, 52, 64, 81, 84, 101, 128, 137, 144, 256};
  const unsigned widths[] = {7, 8, 9};
  uint64_t seed = 12345;
  History g;
  for (unsigned n = 0; n < 600; n++) {
    seed = seed * 6364136223846793005ull + 1442695040888963407ull;
    bool bit = seed >> 61 & 1;
    for (unsigned length : lengths)
      for (unsigned width : widths) {
        unsigned before = fold(g, length, width);
        unsigned rotated = ((before << 1) | (before >> (width - 1))) & ((1u << width) - 1);
        unsigned expected = rotated ^ unsigned(bit) ^ (unsigned(g.bits[length - 1]) << (length % width));
        History next = g;
        shift(next, bit);
        if (fold(next, length, width) != expected) {
          EXPECT(fold(next, length, width) == expected);
          return;
        }
      }
    shift(g, bit);
  }
  EXPECT(g.ptr == 600 % 512);
}

static void test_snapshot_bits() {
  History h;
  h.bits[7] = h.bits[5] = 1;
  h.bits[15] = 1;
  Folds f = folds_of(h, 6);
  EXPECT(f.drop[0] == 0x5);
  EXPECT(f.drop[8] == 0x1);
  EXPECT(f.drop[6] == 0 && f.drop[7] == 0 && f.index[6] == 0 && f.tag1[7] == 0);
  EXPECT(history_length(4, 2) == 101 && history_length(8, 6) == 137 && history_length(6, 5) == 256);
  EXPECT(history_length(6, 6) == 0);
}

// S = 0x80123456: S[13:7] 0x68, S[20:14] 0x48, S[4:1] 0xb, S[6:5] 2, S[29:21] 0
static void test_hashes() {
  const uint64_t s = 0x80123456;
  EXPECT(tage_index(s, 0) == 0x1e2);
  EXPECT(tage_index(s, 0x7f) == 0x01e);
  EXPECT(tage_tag(s, 0, 0) == 0x160);
  EXPECT(tage_tag(s, 0x1ff, 0xff) == 0x161);
  EXPECT(ind_index(s, 0x01) == 0x1e6);
  EXPECT(ind_tag(s) == 0x160);
}

static void test_direction() {
  Meta m;
  cold_meta(m, 0x80000100, 6);
  unsigned tag = m.tage[0].tag;
  m.tage[1].slot[0] = tagged(tag, 2, 0);
  m.tage[4].slot[0] = tagged(tag, 5, 1);
  m.tage[5].slot[0] = tagged(tag ^ 1, 0, 0);
  m.ctr[0] = 0;
  Direction d = tage_direction(m, 6, 0);
  EXPECT(d.provider == 4 && d.alternate == 1 && d.taken);

  // no tagged hit: the bimodal counter decides
  m.ctr[1] = 2;
  d = tage_direction(m, 6, 1);
  EXPECT(d.provider < 0 && d.alternate < 0 && d.taken);
  m.ctr[1] = 1;
  EXPECT(!tage_direction(m, 6, 1).taken);

  // a provider of counter 3 says not taken over a taken bimodal counter
  m.tage[4].slot[0].ctr = 3;
  m.ctr[0] = 3;
  EXPECT(!tage_direction(m, 6, 0).taken);

  // a table at or above TAGE_TABLES never provides
  EXPECT(tage_direction(m, 4, 0).provider == 1);
}

// predicted not taken by the bimodal base, resolved taken: table 0 gets a new entry
static void test_allocate_first() {
  const uint64_t s = 0x80000200;
  Block b = cond_block(s, 3, 1, false);
  resolve(b, 2, kCond, true, s + 0x40);
  Training t = train_block(b, 6);
  EXPECT(t.tage.size() == 1);
  const TageWrite *w = find(t, 0, 0);
  EXPECT(w && w->index == b.meta.tage[0].index && w->entry.tag == b.meta.tage[0].tag);
  EXPECT(w && w->entry.valid && w->entry.ctr == 4 && w->entry.u == 0);
  EXPECT(t.bim.we == 1 && t.bim.ctr[0] == 2);
  EXPECT(!t.ind.we);

  // predicted taken, resolved not taken: the new entry starts at 3
  Block c = cond_block(s, 3, 2, true);
  resolve(c, 2, kCond, false, s + 0x40);
  Training u = train_block(c, 6);
  const TageWrite *x = find(u, 0, 0);
  EXPECT(u.tage.size() == 1 && x && x->entry.ctr == 3 && x->entry.u == 0);
}

// provider T2 and alternate T0 both say taken, the branch is not taken
static void test_provider_alternate_allocate() {
  const uint64_t s = 0x80000300;
  Block b = cond_block(s, 5, 3, true);
  unsigned tag = b.meta.tage[0].tag;
  b.meta.tage[0].slot[0] = tagged(tag, 5, 2);
  b.meta.tage[2].slot[0] = tagged(tag, 4, 0);
  b.meta.tage[3].slot[0] = tagged(tag ^ 0x10, 6, 1);
  b.meta.tage[4].slot[0] = tagged(tag ^ 0x20, 1, 0);
  b.meta.tage[5].slot[0] = tagged(tag ^ 0x30, 1, 2);
  resolve(b, 4, kCond, false, s + 0x40);
  Training t = train_block(b, 6);

  // provider: counter down, u kept because provider and alternate agreed
  const TageWrite *p = find(t, 2, 0);
  EXPECT(p && p->entry.ctr == 3 && p->entry.u == 0 && p->entry.tag == tag);

  // alternate: the provider's u is 0, so its counter moves too
  const TageWrite *a = find(t, 0, 0);
  EXPECT(a && a->entry.ctr == 4 && a->entry.u == 2);

  // allocation in the lowest candidate with u 0 (T4), T3 and T5 untouched
  const TageWrite *n = find(t, 4, 0);
  EXPECT(n && n->entry.tag == b.meta.tage[4].tag && n->entry.ctr == 3 && n->entry.u == 0);
  EXPECT(!find(t, 3, 0) && !find(t, 5, 0) && !find(t, 1, 0));
  EXPECT(t.tage.size() == 3 && t.allocations == 1);
}

// every candidate above the provider is useful: each loses one u step, nothing is allocated
static void test_decrement() {
  const uint64_t s = 0x80000400;
  Block b = cond_block(s, 2, 2, false);
  unsigned tag = b.meta.tage[0].tag;
  b.meta.tage[3].slot[0] = tagged(tag, 3, 2);
  b.meta.tage[4].slot[0] = tagged(tag ^ 1, 0, 1);
  b.meta.tage[5].slot[0] = tagged(tag ^ 2, 7, 3);
  resolve(b, 1, kCond, true, s + 0x40);
  Training t = train_block(b, 6);

  // provider said not taken, the bimodal alternate taken: the provider was wrong, u drops
  const TageWrite *p = find(t, 3, 0);
  EXPECT(p && p->entry.ctr == 4 && p->entry.u == 1);
  const TageWrite *x = find(t, 4, 0);
  const TageWrite *y = find(t, 5, 0);
  EXPECT(x && x->entry.u == 0 && x->entry.ctr == 0 && x->entry.tag == (tag ^ 1));
  EXPECT(y && y->entry.u == 2 && y->entry.ctr == 7);
  EXPECT(t.tage.size() == 3 && t.decrements == 1 && t.allocations == 0);

  // with four tables, T3 is the last one and there is no candidate at all
  Block c = b;
  Training u = train_block(c, 4);
  EXPECT(u.tage.size() == 1 && find(u, 3, 0) && u.decrements == 0);
}

// a correct, saturated provider writes nothing
static void test_no_change() {
  const uint64_t s = 0x80000500;
  Block b = cond_block(s, 6, 0, true);
  unsigned tag = b.meta.tage[0].tag;
  b.meta.tage[1].slot[0] = tagged(tag, 7, 3);
  Training t = train_block(b, 6);
  EXPECT(t.tage.empty());

  // the same provider not yet saturated in u: the counter stays, u rises
  b.meta.tage[1].slot[0].u = 1;
  Training u = train_block(b, 6);
  const TageWrite *p = find(u, 1, 0);
  EXPECT(u.tage.size() == 1 && p && p->entry.ctr == 7 && p->entry.u == 2);
}

// slot positions follow the prediction, and an excluded first instruction trains nothing
static void test_slots() {
  const uint64_t s = 0x80000600;
  Block b = cond_block(s, 2, 1, false);
  b.pred.slot[1] = cond_slot(9, s + 0x80);
  b.meta.entry.slot[1] = b.pred.slot[1];
  b.meta.ctr[1] = 1;
  b.pred.hist_cnt = 2;
  resolve(b, 8, kCond, true, s + 0x80);
  Training t = train_block(b, 6);

  // slot 0 executed not taken as predicted, slot 1 mispredicted and allocates in its own half
  EXPECT(t.tage.size() == 1 && find(t, 0, 1) && find(t, 0, 1)->entry.ctr == 4);

  Block c = cond_block(s, 2, 1, false);
  c.has_redirect = true;
  c.redirect.cause = kException;
  c.redirect.offset = 0;
  c.redirect.include = false;
  Training u = train_block(c, 6);
  EXPECT(u.tage.empty() && u.bim.we == 0 && !u.btb_we);
}

static void test_indirect() {
  const uint64_t s = 0x80000700;
  Block b;
  b.start = s;
  b.limit = block_limit(s);
  b.pred.end = 15;
  b.pred.target = s + 32;
  cold_meta(b.meta, s, 6);
  b.meta.ind.index = ind_index(s, 0x15);
  resolve(b, 6, kInd, true, 0x80004000);
  Training t = train_block(b, 6);
  EXPECT(t.ind.we && t.ind.index == b.meta.ind.index && t.ind.entry.tag == ind_tag(s));
  EXPECT(t.ind.entry.target == 0x80004000 && t.tage.empty());

  // the entry already holds the target: no write
  b.meta.ind.entry.valid = true;
  b.meta.ind.entry.tag = ind_tag(s);
  b.meta.ind.entry.target = 0x80004000;
  EXPECT(!train_block(b, 6).ind.we);

  // a different target rewrites it, and so does an icall
  b.redirect.br_target = 0x80005000;
  b.redirect.kind = kIcall;
  Training u = train_block(b, 6);
  EXPECT(u.ind.we && u.ind.entry.target == 0x80005000);

  // a 32-bit indirect jump at parcel 15 crosses the limit and is not learned
  resolve(b, 15, kInd, true, 0x80004000);
  EXPECT(!train_block(b, 6).ind.we);

  // a return is left to the return stack
  resolve(b, 6, kRet, true, 0x80004000);
  EXPECT(!train_block(b, 6).ind.we);
}

// speculative history through predictions and repairs, driven as the monitor drives the model
static void test_history_repair() {
  const uint64_t f = 0x80002000;
  config(48, 6);
  boot(f);
  pred_model_reset();
  uint64_t cycle = 0;
  auto end = [&]() { cycle_end(cycle++); };
  auto write = [&](unsigned idx, uint64_t start) {
    s0_history(history(), folds_of(history(), 6));
    s0(cycle, idx, start, ras_pointer(), ras_entry(ras_pointer()), false);
  };
  auto predict = [&]() {
    unsigned idx;
    uint64_t start;
    Prediction p;
    Meta m;
    if (preview_s1(cycle, idx, start, p, m)) s1(cycle, idx, p, m);
    return p;
  };

  // cold block 0, then a taken cond branch at parcel 4 found by the back end
  write(0, f);
  end();
  predict();
  end();
  Redirect r;
  r.cause = kMispredict;
  r.idx = 0;
  r.offset = 4;
  r.kind = kCond;
  r.taken = true;
  r.br_target = f + 0x100;
  r.target = f + 0x100;
  r.include = true;
  redirect(cycle, r);
  end();
  EXPECT(history().ptr == 1 && history().bits[0] == 1);

  // block 1 at the target, then an exception on its first instruction restores its snapshot
  write(1, f + 0x100);
  end();
  predict();
  end();
  EXPECT(history().ptr == 1);
  commit(cycle, 0, true);
  end();
  r.cause = kException;
  r.idx = 1;
  r.offset = 0;
  r.include = false;
  r.kind = kNone;
  r.target = f + 0x800;
  redirect(cycle, r);
  end();
  EXPECT(history().ptr == 1 && history().bits[0] == 1);

  // training of block 0 installs its branch: slot 0 cond, end 5, counter 2
  train(cycle, 0, f);
  end();
  end();
  Training t;
  EXPECT(preview_write(cycle, t));
  EXPECT(t.btb_we && t.btb.entry.slot[0].valid && t.btb.entry.slot[0].end == 5);
  EXPECT(t.bim.we == 1 && t.bim.ctr[0] == 2);
  EXPECT(t.tage.empty());
  btb_write(cycle, t.btb);
  bim_write(cycle, t.bim);
  end();
  end();

  // block 2 at the trap vector jumps back, without a cond branch
  write(2, f + 0x800);
  end();
  predict();
  end();
  r.cause = kMispredict;
  r.idx = 2;
  r.offset = 0;
  r.kind = kJump;
  r.taken = true;
  r.include = true;
  r.br_target = f;
  r.target = f;
  redirect(cycle, r);
  end();
  EXPECT(history().ptr == 1);

  // block 3 at f predicts the branch taken from the bimodal base and shifts in a 1
  write(3, f);
  end();
  Prediction p = predict();
  EXPECT(p.hit && p.taken && p.end == 5 && p.hist_cnt == 1 && p.hist_taken);
  EXPECT(history().ptr == 2 && history().bits[0] == 1 && history().bits[1] == 1);
  end();

  // a mispredict at parcel 4 (not taken) replaces the 1 by a 0
  r.cause = kMispredict;
  r.idx = 3;
  r.offset = 4;
  r.kind = kCond;
  r.taken = false;
  r.include = true;
  r.target = f + 12;
  redirect(cycle, r);
  end();
  EXPECT(history().ptr == 2 && history().bits[0] == 0 && history().bits[1] == 1);

  // a later instruction of block 3: the slot before it shifts a 0, the named cond branch its own bit
  r.offset = 7;
  r.taken = true;
  r.target = f + 0x300;
  redirect(cycle, r);
  end();
  EXPECT(history().ptr == 3 && history().bits[0] == 1 && history().bits[1] == 0 && history().bits[2] == 1);

  // an interrupt before the slot restores the snapshot only
  r.cause = kInterrupt;
  r.offset = 2;
  r.include = false;
  r.kind = kNone;
  redirect(cycle, r);
  end();
  EXPECT(history().ptr == 1 && history().bits[0] == 1);

  // a wrong snapshot pointer in s0 is reported
  s0_history(History(), folds_of(history(), 6));
  s0(cycle, 4, f + 0x300, ras_pointer(), ras_entry(ras_pointer()), false);
  end();
  predict();
  EXPECT(!pred_model_ok());
  printf("expected mismatch: %s\n", pred_model_error().c_str());
}

int main() {
  test_fold();
  test_snapshot_bits();
  test_hashes();
  test_direction();
  test_allocate_first();
  test_provider_alternate_allocate();
  test_decrement();
  test_no_change();
  test_slots();
  test_indirect();
  test_history_repair();
  printf("%s: %d failure(s)\n", failures ? "FAIL" : "PASS", failures);
  return failures ? 1 : 0;
}
