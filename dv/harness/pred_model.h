#ifndef NFE_PRED_MODEL_H
#define NFE_PRED_MODEL_H

#include <bitset>
#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

void pred_model_reset();
bool pred_model_ok();
std::string pred_model_error();
void pred_model_stats(FILE *out);

// prediction bubbles per taken block and lookups replayed behind training writes. Only BTB and indirect
// writes replay a lookup of their bank, bimodal and tagged writes never do, and such a write holds training
// instead when it meets the first lookup after a redirect.
struct PredictionBubbles {
  uint64_t micro_taken = 0;
  uint64_t micro_bubbles = 0;
  uint64_t micro_max = 0;
  uint64_t main_taken = 0;
  uint64_t main_bubbles = 0;
  uint64_t main_max = 0;
  uint64_t cut_taken = 0;
  uint64_t excluded_full = 0;
  uint64_t excluded_redirect = 0;
  uint64_t excluded_replay = 0;
  uint64_t training_writes = 0;
  uint64_t replay_writes = 0;
  uint64_t replays = 0;
  uint64_t idle_without_cause = 0;
  uint64_t same_bank_launches = 0;
  uint64_t read_old_lookups = 0;

  // first lookups after a redirect other than a debug halt, and by redirect cause those that met a BTB or
  // indirect write to their bank and held training for a cycle
  uint64_t redirect_lookups = 0;
  uint64_t training_holds[8] = {};

  // main-BTB taken blocks split by where the direction of their taken slot came from
  uint64_t main_tagged_taken = 0;
  uint64_t main_tagged_bubbles = 0;
  uint64_t main_tagged_max = 0;
  uint64_t main_other_taken = 0;
  uint64_t main_other_bubbles = 0;
  uint64_t main_other_max = 0;

  // successor-table hits, counted once the design exports the hint
  bool successor_observed = false;
  uint64_t successor_hits = 0;
};
PredictionBubbles pred_model_bubbles();
uint64_t pred_model_decrements();
uint64_t pred_model_repeated_repairs();
void pred_model_mispredicts(FILE *out, uint64_t committed);

// exception and interrupt redirects at offset 0 of their entry, element 0 for exceptions and 1 for
// interrupts. Caught up means that the named entry was the only released entry left untrained at the
// end of the redirect cycle, and reached that the next entry was then written in the following cycle
// and went on to its own training step, and writing that this step wrote an array.
struct BlockStartTraps {
  uint64_t redirects[2] = {};
  uint64_t caught_up[2] = {};
  uint64_t reached[2] = {};
  uint64_t writing[2] = {};
};
BlockStartTraps pred_model_block_start_traps();

namespace pred_model {

constexpr unsigned kBtbSets = 1024;
constexpr unsigned kBtbWays = 4;
constexpr unsigned kBimEntries = 4096;
constexpr unsigned kRasEntries = 32;
constexpr unsigned kBlockParcels = 16;
constexpr uint64_t kVaMask = (uint64_t(1) << 41) - 1;
constexpr unsigned kTageMaxTables = 8;
constexpr unsigned kTageEntries = 512;
constexpr unsigned kIndEntries = 512;
constexpr unsigned kHistLength = 256;
constexpr unsigned kHistBuffer = 512;
constexpr unsigned kIndHistLength = 16;

enum Kind : unsigned { kNone = 0, kCond, kJump, kCall, kInd, kIcall, kRet };

enum Cause : unsigned {
  kMispredict = 0,
  kException,
  kInterrupt,
  kDebugHalt,
  kFenceI,
  kSfenceVma,
  kContext,
  kPredecode
};

struct Slot {
  bool valid = false;
  unsigned kind = kNone;
  unsigned end = 0;
  uint64_t target = 0;
};

struct Entry {
  uint32_t tag = 0;
  unsigned ft = 16;
  Slot slot[2];
};

struct TageEntry {
  bool valid = false;
  unsigned tag = 0;
  unsigned ctr = 0;
  unsigned u = 0;
};

struct IndEntry {
  bool valid = false;
  unsigned tag = 0;
  uint64_t target = 0;
};

// h[i] is bit i, h[0] the newest direction; ptr is the pointer P into the 512-bit buffer
struct History {
  std::bitset<kHistLength> bits;
  unsigned ptr = 0;
};

// folded registers and the outgoing bits of a history, as the snapshot reports them
struct Folds {
  unsigned index[kTageMaxTables] = {};
  unsigned tag1[kTageMaxTables] = {};
  unsigned tag2[kTageMaxTables] = {};
  unsigned ind = 0;
  // bit j of drop[t] is h[L_t - 1 - j]; element 8 belongs to the indirect table
  unsigned drop[kTageMaxTables + 1] = {};
};

struct Prediction {
  unsigned end = 0;
  bool taken = false;
  unsigned taken_slot = 0;
  uint64_t target = 0;
  bool hit = false;
  Slot slot[2];
  unsigned hist_cnt = 0;
  bool hist_taken = false;
};

struct TageMeta {
  unsigned index = 0;
  unsigned tag = 0;
  TageEntry slot[2];
};

struct IndMeta {
  unsigned index = 0;
  unsigned tag = 0;
  IndEntry entry;
};

struct Meta {
  unsigned hit_way = 0;
  unsigned set_valid = 0;
  Entry entry;
  unsigned ctr[2] = {0, 0};
  bool ctr_known[2] = {false, false};
  TageMeta tage[kTageMaxTables];
  IndMeta ind;
};

struct Redirect {
  unsigned cause = kMispredict;
  unsigned idx = 0;
  unsigned offset = 0;
  uint64_t target = 0;
  bool include = false;
  unsigned kind = kNone;
  bool taken = false;
  bool rvc = false;
  uint64_t br_target = 0;
};

struct Block {
  unsigned idx = 0;
  uint64_t start = 0;
  unsigned limit = 16;
  Prediction pred;
  Meta meta;
  unsigned snap_ptr = 0;
  uint64_t snap_top = 0;
  bool snap_top_known = false;
  History snap_hist;
  bool has_redirect = false;
  Redirect redirect;
};

struct BtbWrite {
  unsigned set = 0;
  unsigned way = 0;
  Entry entry;
};

struct BimWrite {
  unsigned we = 0;
  unsigned index = 0;
  unsigned ctr[2] = {0, 0};
};

struct TageWrite {
  unsigned table = 0;
  unsigned slot = 0;
  unsigned index = 0;
  TageEntry entry;
};

struct IndWrite {
  bool we = false;
  unsigned index = 0;
  IndEntry entry;
};

struct Training {
  bool btb_we = false;
  BtbWrite btb;
  BimWrite bim;
  std::vector<TageWrite> tage;
  IndWrite ind;
  unsigned allocations = 0;
  unsigned decrements = 0;
  std::string spec_error;
};

// where the direction of one cond slot comes from
struct Direction {
  int provider = -1;
  int alternate = -1;
  bool taken = false;
};

// pure pieces, also used by the unit test
unsigned block_limit(uint64_t start);
unsigned btb_set(uint64_t start);
uint32_t btb_tag(uint64_t start);
unsigned bim_index(uint64_t start);
bool entry_equal(const Entry &a, const Entry &b);
unsigned history_length(unsigned tables, unsigned table);
unsigned fold(const History &h, unsigned length, unsigned width);
void shift(History &h, bool taken);
Folds folds_of(const History &h, unsigned tables);
unsigned tage_index(uint64_t start, unsigned index_fold);
unsigned tage_tag(uint64_t start, unsigned tag1_fold, unsigned tag2_fold);
unsigned ind_index(uint64_t start, unsigned ind_fold);
unsigned ind_tag(uint64_t start);
bool tage_hit(const TageMeta &meta, unsigned slot);
Direction tage_direction(const Meta &meta, unsigned tables, unsigned slot);
Training train_block(const Block &block, unsigned tables = 6);

// event inputs, in the order the monitor calls them within one cycle
void config(unsigned ftq_depth, unsigned tage_tables = 6);
void boot(uint64_t addr);
void pipe_state(uint64_t cycle, bool s0_write, bool override, bool full);
void commit(uint64_t cycle, unsigned idx, bool last);
void redirect(uint64_t cycle, const Redirect &r);
void s1(uint64_t cycle, unsigned idx, const Prediction &pred, const Meta &meta);
void s0_history(const History &h, const Folds &folds);
void s0(uint64_t cycle, unsigned idx, uint64_t start, unsigned snap_ptr, uint64_t snap_top,
        bool override);
void train(uint64_t cycle, unsigned idx, uint64_t start);
void btb_write(uint64_t cycle, const BtbWrite &w);
void bim_write(uint64_t cycle, const BimWrite &w);
void tage_write(uint64_t cycle, const TageWrite &w);
void ind_write(uint64_t cycle, const IndWrite &w);
void successor_observed();
void successor_hit(uint64_t cycle);
void cycle_end(uint64_t cycle);

// model state, for tests
bool preview_s1(uint64_t cycle, unsigned &idx, uint64_t &start, Prediction &p, Meta &meta);
bool preview_write(uint64_t cycle, Training &t);
uint64_t next_start();
unsigned ras_pointer();
const History &history();
uint64_t ras_entry(unsigned i);
const Block *last_trained();

}  // namespace pred_model

#endif
