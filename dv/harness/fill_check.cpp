#include <algorithm>
#include <cstdio>
#include <deque>
#include <string>
#include <vector>

#include <svdpi.h>

#include "harness.h"

namespace {

constexpr unsigned kBuffers = 8;
constexpr uint64_t kLive = ~0ull;
constexpr uint64_t kBlockBytes = 32;

struct Block {
  unsigned ftq_idx = 0;
  uint64_t start = 0;
  uint64_t written = 0;
  uint64_t ended = kLive;
  unsigned privileges = 0;
  std::vector<uint64_t> lines;
};

// the allocating block as it stood in the cycle of the allocation
struct Allocation {
  bool valid = false;
  bool found = false;
  unsigned ftq_idx = 0;
  uint64_t cycle = 0;
  Block block;
};

struct Walk {
  uint64_t vpn = 0;
  WalkResult result;
};

struct State {
  const Memory *memory = nullptr;
  std::vector<Walk> walks;
  uint64_t now = 0;
  unsigned priv = 3;
  uint64_t satp = 0;
  bool observed = false;
  std::deque<Block> blocks;
  uint64_t checked = 0, either = 0;
  uint64_t last_beat[kBuffers] = {};
  Allocation allocation[kBuffers];
  unsigned privileges_since_reset = 0;
} state;

void add_line(Block &block, uint64_t pa) {
  uint64_t line = pa & ~(kLineBytes - 1);
  if (std::find(block.lines.begin(), block.lines.end(), line) == block.lines.end()) block.lines.push_back(line);
}

// physical lines of a block's longest extent, 16 parcels or up to its page end. The ITLB may
// still hold a walk of a mapping that memory no longer has, so every walk of the page counts.
void add_lines(Block &block, uint64_t satp, unsigned priv) {
  if (!state.memory) return;
  uint64_t page_end = (block.start | (kPageBytes - 1)) + 1;
  uint64_t last = std::min(block.start + kBlockBytes, page_end) - 1;
  bool translated = (satp >> 60) == 8 && priv != 3;
  for (uint64_t va : {block.start, last}) {
    uint64_t pa = 0;
    if (translate_fetch(*state.memory, satp, priv, va, pa)) add_line(block, pa);
    if (!translated) continue;
    uint64_t vpn = (va >> 12) & ((1ull << 27) - 1);
    for (const Walk &walk : state.walks) {
      unsigned shift = 9 * walk.result.level;
      if ((walk.vpn >> shift) != (vpn >> shift)) continue;
      uint64_t span = 1ull << (12 + shift);
      add_line(block, (walk.result.ppn << 12) | (va & (span - 1)));
    }
  }
}

// blocks that ended before every buffer's last beat can no longer have allocated a buffer
void prune() {
  uint64_t oldest = kLive;
  for (unsigned i = 0; i < kBuffers; i++) {
    oldest = std::min(oldest, state.last_beat[i]);
    if (state.allocation[i].valid) oldest = std::min(oldest, state.allocation[i].cycle);
  }
  while (!state.blocks.empty() && state.blocks.front().ended != kLive && state.blocks.front().ended < oldest)
    state.blocks.pop_front();
}

const Block *block_at(unsigned ftq_idx, uint64_t cycle) {
  for (auto block = state.blocks.rbegin(); block != state.blocks.rend(); ++block)
    if (block->ftq_idx == ftq_idx && block->written < cycle) return &*block;
  return nullptr;
}

}  // namespace

void fill_watch_reset(uint64_t cycle) {
  state.privileges_since_reset = 0;
  state.blocks.clear();
  state.walks.clear();
  for (unsigned i = 0; i < kBuffers; i++) {
    state.last_beat[i] = cycle;
    state.allocation[i] = Allocation();
  }
}

// every block still being fetched sees each privilege and page table that priv_i and satp_i show
void fill_watch_context(uint64_t cycle, unsigned priv, uint64_t satp, const Memory &memory) {
  state.memory = &memory;
  state.now = cycle;
  state.privileges_since_reset |= 1u << priv;
  if (priv == state.priv && satp == state.satp) return;
  state.priv = priv;
  state.satp = satp;
  for (auto block = state.blocks.rbegin(); block != state.blocks.rend(); ++block) {
    if (block->ended != kLive) continue;
    block->privileges |= 1u << priv;
    add_lines(*block, satp, priv);
  }
}

void fill_watch_blocks(bool reset, bool s0_wr, unsigned s0_idx, uint64_t s0_start, bool s1_override,
                       bool redirect_valid, bool dec_pop, unsigned dec_idx) {
  if (reset) {
    fill_watch_reset(state.now);
    return;
  }

  // a block leaves the lookups when the fetch path takes it
  if (dec_pop) {
    for (auto block = state.blocks.rbegin(); block != state.blocks.rend(); ++block)
      if (block->ftq_idx == dec_idx && block->ended == kLive) {
        block->ended = state.now;
        break;
      }
  }

  // an overridden s0 block may already have been taken by the fetch bypass
  if (s0_wr) {
    Block block;
    block.ftq_idx = s0_idx;
    block.start = s0_start;
    block.written = state.now;
    block.privileges = 1u << state.priv;
    if (s1_override) block.ended = state.now;
    add_lines(block, state.satp, state.priv);
    state.blocks.push_back(block);
  }

  // the applied redirect discards every block not yet taken, the s0 block of its cycle too
  if (redirect_valid)
    for (Block &block : state.blocks)
      if (block.ended == kLive) block.ended = state.now;

  prune();
}

void fill_watch_walk(uint64_t vpn, const WalkResult &result) {
  if (result.page_fault || result.access_fault) return;
  for (const Walk &walk : state.walks)
    if (walk.vpn == vpn && walk.result.ppn == result.ppn && walk.result.level == result.level) return;
  state.walks.push_back({vpn, result});
  for (Block &block : state.blocks)
    if (block.ended == kLive) add_lines(block, state.satp, state.priv);
}

void fill_watch_last_beat(unsigned id, uint64_t cycle) {
  if (id < kBuffers) state.last_beat[id] = cycle;
}

bool fill_watch_observed() { return state.observed; }

// privileges (bit p for priv_i p) that the lookup which allocated buffer id for this line may
// have had. With the allocation observation point the block is the one it names, otherwise it
// is any block of the line that was in fetch after the buffer's last beat.
unsigned fill_watch_privileges(unsigned id, uint64_t line, uint64_t cycle, std::string &why) {
  char text[200];
  unsigned privileges = 0;
  if (id >= kBuffers) return 0;

#ifdef NFE_PORTS_ONLY
  // without the blocks from the observation points, any privilege shown since reset is allowed
  (void)line;
  (void)cycle;
  std::snprintf(text, sizeof text, "ports-only build, privileges 0x%x shown by priv_i since reset",
                state.privileges_since_reset);
  why = text;
  state.checked++;
  if ((state.privileges_since_reset & 1u) && (state.privileges_since_reset & ~1u)) state.either++;
  return state.privileges_since_reset;
#endif

  if (state.observed) {
    const Allocation &allocation = state.allocation[id];
    if (!allocation.valid || allocation.cycle < state.last_beat[id]) {
      std::snprintf(text, sizeof text, "no allocation of buffer %u observed since its last beat in cycle %llu", id,
                    (unsigned long long)state.last_beat[id]);
      why = text;
      return 0;
    }
    const Block *block = &allocation.block;
    if (!allocation.found) {
      std::snprintf(text, sizeof text, "buffer %u allocated in cycle %llu for FTQ entry %u, which no block holds", id,
                    (unsigned long long)allocation.cycle, allocation.ftq_idx);
      why = text;
      return 0;
    }
    bool covers = std::find(block->lines.begin(), block->lines.end(), line) != block->lines.end();
    std::snprintf(text, sizeof text, "allocated in cycle %llu by entry %u at 0x%llx, written in cycle %llu%s",
                  (unsigned long long)allocation.cycle, allocation.ftq_idx, (unsigned long long)block->start,
                  (unsigned long long)block->written, covers ? "" : ", which does not hold the line");
    why = text;
    state.checked++;
    if ((block->privileges & 1u) && (block->privileges & ~1u)) state.either++;
    return covers ? block->privileges : 0;
  }

  uint64_t free_from = state.last_beat[id];
  unsigned blocks = 0;
  uint64_t first = 0, last = 0;
  for (const Block &block : state.blocks) {
    if (block.written > cycle || block.ended < free_from) continue;
    if (std::find(block.lines.begin(), block.lines.end(), line) == block.lines.end()) continue;
    privileges |= block.privileges;
    if (!blocks++) first = block.written;
    last = block.written;
  }
  std::snprintf(text, sizeof text,
                "%u blocks of the line written in cycles %llu to %llu and fetched after the buffer's last beat in "
                "cycle %llu",
                blocks, (unsigned long long)first, (unsigned long long)last, (unsigned long long)free_from);
  why = text;
  state.checked++;
  if ((privileges & 1u) && (privileges & ~1u)) state.either++;
  return privileges;
}

void fill_watch_counts(uint64_t &checked, uint64_t &either) {
  checked = state.checked;
  either = state.either;
}

extern "C" void nfe_fill_dpi_present() { state.observed = true; }

extern "C" void nfe_fill_dpi_alloc(unsigned int buffer, unsigned int ftq_idx) {
  if (buffer >= kBuffers) return;
  Allocation &allocation = state.allocation[buffer];
  allocation.valid = true;
  allocation.ftq_idx = ftq_idx;
  allocation.cycle = state.now;
  const Block *block = block_at(ftq_idx, state.now);
  allocation.found = block != nullptr;
  if (block) allocation.block = *block;
}
