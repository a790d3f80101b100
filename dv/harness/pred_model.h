#ifndef NFE_PRED_MODEL_H
#define NFE_PRED_MODEL_H

#include <cstdint>
#include <cstdio>
#include <string>

void pred_model_reset();
bool pred_model_ok();
std::string pred_model_error();
void pred_model_stats(FILE *out);

// prediction bubbles per taken block and lookups replayed behind training writes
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
  uint64_t replays = 0;
  uint64_t idle_without_cause = 0;
  uint64_t same_bank_launches = 0;
};
PredictionBubbles pred_model_bubbles();

namespace pred_model {

constexpr unsigned kBtbSets = 1024;
constexpr unsigned kBtbWays = 4;
constexpr unsigned kBimEntries = 4096;
constexpr unsigned kRasEntries = 32;
constexpr unsigned kBlockParcels = 16;
constexpr uint64_t kVaMask = (uint64_t(1) << 41) - 1;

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

struct Prediction {
  unsigned end = 0;
  bool taken = false;
  unsigned taken_slot = 0;
  uint64_t target = 0;
  bool hit = false;
  Slot slot[2];
};

struct Meta {
  unsigned hit_way = 0;
  unsigned set_valid = 0;
  Entry entry;
  unsigned ctr[2] = {0, 0};
  bool ctr_known[2] = {false, false};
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

struct Training {
  bool btb_we = false;
  BtbWrite btb;
  BimWrite bim;
  std::string spec_error;
};

// pure pieces, also used by the unit test
unsigned block_limit(uint64_t start);
unsigned btb_set(uint64_t start);
uint32_t btb_tag(uint64_t start);
unsigned bim_index(uint64_t start);
bool entry_equal(const Entry &a, const Entry &b);
Training train_block(const Block &block);

// event inputs, in the order the monitor calls them within one cycle
void config(unsigned ftq_depth);
void boot(uint64_t addr);
void pipe_state(uint64_t cycle, bool s0_write, bool override, bool full);
void commit(uint64_t cycle, unsigned idx, bool last);
void redirect(uint64_t cycle, const Redirect &r);
void s1(uint64_t cycle, unsigned idx, const Prediction &pred, const Meta &meta);
void s0(uint64_t cycle, unsigned idx, uint64_t start, unsigned snap_ptr, uint64_t snap_top,
        bool override);
void train(uint64_t cycle, unsigned idx, uint64_t start);
void btb_write(uint64_t cycle, const BtbWrite &w);
void bim_write(uint64_t cycle, const BimWrite &w);
void cycle_end(uint64_t cycle);

// model state, for tests
bool preview_s1(uint64_t cycle, unsigned &idx, uint64_t &start, Prediction &p, Meta &meta);
bool preview_write(uint64_t cycle, Training &t);
uint64_t next_start();
unsigned ras_pointer();
uint64_t ras_entry(unsigned i);
const Block *last_trained();

}  // namespace pred_model

#endif
