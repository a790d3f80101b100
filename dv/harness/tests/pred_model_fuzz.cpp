#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>

#include "pred_model.h"

using namespace pred_model;

namespace {

uint64_t mix(uint64_t z) {
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

struct Rng {
  uint64_t state;
  uint64_t next() { return mix(state += 0x9e3779b97f4a7c15ull); }
  unsigned below(unsigned n) { return unsigned(next() % n); }
  bool chance(unsigned percent) { return below(100) < percent; }
};

struct Instruction {
  unsigned kind;
  bool rvc;
  uint64_t target;
};

// a fixed program: each 4-byte word holds one 32-bit or two 16-bit instructions
const uint64_t kBase = 0x80000f00;

bool wide_word(uint64_t pc) { return mix((pc >> 2) * 17 + 3) & 1; }

bool instruction_start(uint64_t pc) { return !(wide_word(pc) && (pc & 2)); }

Instruction at(uint64_t pc) {
  uint64_t h = mix(pc * 31 + 7);
  Instruction i;
  unsigned r = h % 100;
  i.kind = r < 60 ? kNone : r < 80 ? kCond : r < 86 ? kJump : r < 91 ? kCall : r < 96 ? kRet : r < 98 ? kInd : kIcall;
  i.rvc = !wide_word(pc);
  i.target = kBase + 4 * ((h >> 16) % 512);
  return i;
}

struct Live {
  unsigned idx;
  uint64_t start;
  bool predicted;
  Prediction pred;
};

}  // namespace

int main(int argc, char **argv) {
  unsigned seed = argc > 1 ? unsigned(atoi(argv[1])) : 1;
  uint64_t cycles = argc > 2 ? strtoull(argv[2], nullptr, 0) : 200000;
  const unsigned depth = 16;
  Rng rng{seed};
  config(depth);
  boot(kBase);
  pred_model_reset();

  std::deque<Live> live;
  std::deque<Live> released;
  unsigned write_idx = 0;
  bool halted = false;
  unsigned long redirects = 0, commits = 0;

  for (uint64_t cycle = 0; cycle < cycles && pred_model_ok(); cycle++) {
    // commits, oldest first
    if (rng.chance(30)) {
      unsigned count = 1 + rng.below(3);
      for (unsigned n = 0; n < count && !live.empty() && live.front().predicted; n++) {
        if (live.size() > 1 && live[1].predicted && rng.chance(20)) {
          // a micro-op of the next entry releases the oldest one
          commit(cycle, live[1].idx, false);
        } else {
          commit(cycle, live.front().idx, true);
        }
        released.push_back(live.front());
        live.pop_front();
        commits++;
      }
    }

    // redirect at a predicted entry
    bool redirected = false;
    for (int attempt = 0; attempt < 1 && !live.empty() && (halted || rng.chance(8)); attempt++) {
      std::deque<unsigned> candidates;
      for (unsigned i = 0; i < live.size(); i++)
        if (live[i].predicted) candidates.push_back(i);
      if (!candidates.empty()) {
        unsigned pick = candidates[rng.below(unsigned(candidates.size()))];
        const Live &b = live[pick];
        Redirect r;
        r.cause = rng.chance(70) ? kMispredict : rng.below(7);
        // a debug halt releases every entry, which leaves nothing for the resuming redirect to name
        if (r.cause == kDebugHalt) r.cause = kException;
        r.idx = b.idx;
        r.offset = rng.below(b.pred.end + 1);
        uint64_t pc = (b.start + 2 * r.offset) & kVaMask;
        if (!instruction_start(pc)) {
          if (r.offset == 0) continue;
          r.offset--;
          pc -= 2;
        }
        Instruction ins = at(pc);
        r.rvc = ins.rvc;
        if (r.cause == kMispredict || r.cause == kPredecode) {
          r.kind = ins.kind;
          r.taken = ins.kind == kCond ? rng.chance(50) : ins.kind != kNone;
          r.br_target = ins.kind == kRet || ins.kind == kInd ? kBase + 4 * rng.below(512) : ins.target;
          r.target = r.taken ? r.br_target : pc + (ins.rvc ? 2 : 4);
        } else if (r.cause == kException || r.cause == kInterrupt || r.cause == kDebugHalt) {
          r.target = kBase + 0x100;
        } else {
          r.rvc = false;
          r.target = pc + 4;
        }
        r.include = r.cause != kException && r.cause != kInterrupt && r.cause != kDebugHalt;
        redirect(cycle, r);
        redirects++;
        redirected = true;
        halted = r.cause == kDebugHalt;
        live.erase(live.begin() + pick + 1, live.end());
        write_idx = (b.idx + 1) % depth;
        if (r.cause == kException || r.cause == kInterrupt || r.cause == kDebugHalt) {
          while (!live.empty()) {
            released.push_back(live.front());
            live.pop_front();
          }
        }
      }
    }

    // final prediction of the block written last cycle, then the next block
    if (!redirected) {
      unsigned idx;
      uint64_t start;
      Prediction p;
      Meta meta;
      if (!live.empty() && !live.back().predicted && preview_s1(cycle, idx, start, p, meta)) {
        s1(cycle, idx, p, meta);
        live.back().predicted = true;
        live.back().pred = p;
      }
      if (!halted && live.size() + released.size() < depth - 1 && rng.chance(85)) {
        unsigned ptr = ras_pointer();
        s0_history(history(), folds_of(history(), 6));
        s0(cycle, write_idx, next_start(), ptr, ras_entry(ptr), false);
        live.push_back(Live{write_idx, next_start(), false, Prediction()});
        write_idx = (write_idx + 1) % depth;
      }
    }

    // training, one entry per cycle at most
    if (!released.empty() && rng.chance(60)) {
      train(cycle, released.front().idx, released.front().start);
      released.pop_front();
    }

    // array writes land two cycles after their step
    Training t;
    if (preview_write(cycle, t)) {
      if (t.btb_we) btb_write(cycle, t.btb);
      if (t.bim.we) bim_write(cycle, t.bim);
      for (const TageWrite &w : t.tage) tage_write(cycle, w);
      if (t.ind.we) ind_write(cycle, t.ind);
    }
    cycle_end(cycle);
  }

  pred_model_stats(stdout);
  printf("redirects %lu, commits %lu\n", redirects, commits);
  PredictionBubbles b = pred_model_bubbles();
  uint64_t holds = 0;
  for (uint64_t count : b.training_holds) holds += count;
  printf("lookups after a redirect %llu, %llu of them held training for a BTB or indirect write to their bank\n",
         (unsigned long long)b.redirect_lookups, (unsigned long long)holds);
  if (!pred_model_ok()) printf("model: %s\n", pred_model_error().c_str());
  printf("%s\n", pred_model_ok() ? "PASS" : "FAIL");
  return pred_model_ok() ? 0 : 1;
}
