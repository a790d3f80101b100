#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <memory>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_decode_top.h"
#include "ref_decoder.h"
#include "verilated.h"

namespace {

constexpr unsigned kDecodeWidth = 6;
constexpr unsigned kQueueWidth = 8;
constexpr unsigned kFtqDepth = 48;
constexpr unsigned kHangCycles = 2000;

uint64_t mask(unsigned width) { return width >= 64 ? ~0ull : (1ull << width) - 1; }

uint64_t sext41(uint64_t value) {
  value &= mask(41);
  return (value ^ (1ull << 40)) - (1ull << 40);
}

// bit access to packed arrays, narrow or wide
template <typename T>
typename std::enable_if<std::is_integral<T>::value, uint64_t>::type get_bits(const T &signal, unsigned lsb,
                                                                             unsigned width) {
  return (uint64_t(signal) >> lsb) & mask(width);
}

template <std::size_t N>
uint64_t get_bits(const VlWide<N> &signal, unsigned lsb, unsigned width) {
  uint64_t value = 0;
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned at = lsb + bit;
    if ((signal[at / 32] >> (at % 32)) & 1u) value |= 1ull << bit;
  }
  return value;
}

template <typename T>
typename std::enable_if<std::is_integral<T>::value>::type set_bits(T &signal, unsigned lsb, unsigned width,
                                                                   uint64_t value) {
  uint64_t word = uint64_t(signal);
  word &= ~(mask(width) << lsb);
  word |= (value & mask(width)) << lsb;
  signal = T(word);
}

template <std::size_t N>
void set_bits(VlWide<N> &signal, unsigned lsb, unsigned width, uint64_t value) {
  for (unsigned bit = 0; bit < width; ++bit) {
    unsigned at = lsb + bit;
    uint32_t one = 1u << (at % 32);
    if ((value >> bit) & 1) signal[at / 32] |= one;
    else signal[at / 32] &= ~one;
  }
}

struct Rng {
  uint64_t state;
  uint64_t next() {
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  }
  unsigned below(unsigned n) { return n == 0 ? 0 : unsigned(next() % n); }
  bool chance(unsigned percent) { return below(100) < percent; }
};

struct Inst {
  uint64_t pc;
  uint32_t bits;
  bool rvc;
  unsigned offset;
  bool last;
  bool pred_taken;
  uint64_t pred_target;
  bool fault;
  unsigned cause;
  uint64_t tval;
};

struct Beat {
  unsigned idx;
  bool block_end;
  std::vector<Inst> insts;
  bool tail = false;
  unsigned tail_idx = 0;
};

struct Expected {
  RefUop uop;
  unsigned offset;
  bool last;
  bool pred_taken;
  uint64_t pred_target;
  uint32_t bits;
};

struct ExpectedBlock {
  unsigned idx;
  std::deque<Expected> uops;
};

// one instruction as the test writes it, before placement in a block
struct Source {
  uint32_t bits;
  bool rvc;
  bool fault;
  unsigned cause;
  uint64_t tval;
};

class Bench {
 public:
  explicit Bench(unsigned seed) : seed_(seed) {
    rng_.state = 0x9e3779b97f4a7c15ull ^ (uint64_t(seed) * 0xbf58476d1ce4e5b9ull);
    if (rng_.state == 0) rng_.state = 1;
    top_ = std::make_unique<Vtb_decode_top>(&context_);
  }

  int run() {
    reset(4);
    test_rvc_all();
    test_rv32_random(200000);
    test_fusion(30000);
    test_fault(5000);
    test_redirect(20000);
    test_tail_redirect(3000);
    drain("end");
    top_->final();

    bool pass = errors_ == 0;
    if (fused_split_ == 0) fail_plain("cover fused pair split across input beats");
    if (tails_ == 0) fail_plain("cover straddler at the head of the next block's beat");
    if (tail_fused_ == 0) fail_plain("cover straddling ADDI fused with its block's LUI");
    if (tail_redirects_ == 0) fail_plain("cover redirect within two cycles of a beat with a straddler");
    if (fused_ == 0) fail_plain("cover fused pair");
    if (redirects_ == 0) fail_plain("cover redirect with blocks in flight");
    pass = errors_ == 0;
    std::printf("%s tb_decode seed=%u cycles=%" PRIu64
                " instructions=%" PRIu64 " uops=%" PRIu64 " fused=%" PRIu64 " illegal=%" PRIu64
                " tails=%" PRIu64 " tail_redirects=%" PRIu64 " redirects=%u errors=%u\n",
                pass ? "PASS" : "FAIL", seed_, cycle_, instructions_, uops_checked_, fused_, illegal_, tails_, tail_redirects_,
                redirects_, errors_);
    return pass ? 0 : 1;
  }

 private:
  unsigned seed_;
  Rng rng_;
  VerilatedContext context_;
  std::unique_ptr<Vtb_decode_top> top_;
  uint64_t cycle_ = 0;
  unsigned errors_ = 0;
  std::string test_ = "reset";

  std::deque<Beat> beats_;
  std::deque<ExpectedBlock> expected_;
  unsigned next_idx_ = 0;
  uint64_t next_pc_ = 0x80000000ull;
  unsigned out_ready_percent_ = 100;
  unsigned in_valid_percent_ = 100;
  unsigned max_beat_ = kDecodeWidth;
  uint64_t last_progress_ = 0;

  uint64_t instructions_ = 0;
  uint64_t uops_checked_ = 0;
  uint64_t fused_ = 0;
  uint64_t fused_split_ = 0;
  uint64_t tails_ = 0;
  uint64_t tail_fused_ = 0;
  uint64_t last_tail_cycle_ = 0;
  uint64_t tail_redirects_ = 0;
  uint64_t illegal_ = 0;
  unsigned redirects_ = 0;
  uint64_t fault_redirects_ = 0;

  void fail_plain(const std::string &what) {
    ++errors_;
    if (errors_ <= 5) std::printf("FAIL tb_decode seed=%u cycle=%" PRIu64 " test=%s %s\n", seed_, cycle_,
                                  test_.c_str(), what.c_str());
  }

  // clock edge with inputs already applied
  void tick() {
    top_->clk_i = 1;
    top_->eval();
    top_->clk_i = 0;
    top_->eval();
    ++cycle_;
  }

  void clear_inputs() {
    top_->redirect_valid_i = 0;
    top_->in_valid_i = 0;
    top_->in_inst_v_i = 0;
    top_->in_block_end_i = 0;
    top_->in_ftq_idx_i = 0;
    top_->in_tail_i = 0;
    top_->in_tail_idx_i = 0;
  }

  void reset(unsigned length) {
    clear_inputs();
    top_->out_ready_i = 1;
    top_->rst_i = 1;
    top_->clk_i = 0;
    top_->eval();
    for (unsigned i = 0; i < length; ++i) tick();
    top_->rst_i = 0;
    beats_.clear();
    expected_.clear();

    // nothing is offered or may come out in the first cycle after reset
    top_->eval();
    if (top_->out_valid_o) fail_plain("out valid in the first cycle after reset");
    tick();
    last_progress_ = cycle_;
  }

  // reference micro-ops of one block, fusing as the decoder must
  void expect_block(const Beat &whole, unsigned idx) {
    ExpectedBlock block;
    block.idx = idx;
    const std::vector<Inst> &insts = whole.insts;
    std::vector<RefUop> decoded(insts.size());
    std::vector<bool> legal(insts.size());
    for (size_t i = 0; i < insts.size(); ++i) {
      const Inst &in = insts[i];
      if (in.fault) {
        decoded[i] = ref_fetch_fault(in.pc, in.cause, in.tval);
        legal[i] = false;
      } else {
        legal[i] = ref_decode(in.pc, in.bits, decoded[i]);
      }
    }
    for (size_t i = 0; i < insts.size();) {
      Expected e;
      RefUop fused;
      size_t lastone = i;
      if (legal[i] && i + 1 < insts.size() && legal[i + 1] && ref_fuse(decoded[i], decoded[i + 1], fused)) {
        e.uop = fused;
        lastone = i + 1;
      } else {
        e.uop = decoded[i];
      }
      e.offset = insts[i].offset;
      e.last = insts[lastone].last;
      e.pred_taken = insts[lastone].last && insts[lastone].pred_taken;
      e.pred_target = insts[lastone].last ? insts[lastone].pred_target : 0;
      e.bits = insts[i].bits;
      block.uops.push_back(e);
      i = lastone + 1;
    }
    expected_.push_back(block);
  }

  // place instructions in one block, cut it into beats, and record the expectation
  void add_block(const std::vector<Source> &sources, bool empty_block = false, bool expected = true) {
    Beat whole;
    unsigned idx = next_idx_;
    next_idx_ = (next_idx_ + 1) % kFtqDepth;
    uint64_t start = next_pc_;
    unsigned offset = 0;
    for (const Source &source : sources) {
      Inst in{};
      in.pc = start + 2ull * offset;
      in.bits = source.rvc ? (source.bits & 0xffffu) : source.bits;
      in.rvc = source.rvc;
      in.offset = offset;
      in.fault = source.fault;
      in.cause = source.cause;
      in.tval = source.tval;
      whole.insts.push_back(in);
      offset += source.rvc ? 1 : 2;
    }
    if (!whole.insts.empty()) {
      Inst &tail = whole.insts.back();
      tail.last = true;
      tail.pred_taken = rng_.chance(50);
      tail.pred_target = rng_.next() & mask(41) & ~1ull;
    }
    next_pc_ = start + 32 + 2ull * rng_.below(64);
    if (rng_.chance(3)) next_pc_ = 0x1ffffff000ull - 2ull * rng_.below(64);
    next_pc_ = sext41(next_pc_) & ~1ull;
    if (expected) {
      instructions_ += whole.insts.size();
      expect_block(whole, idx);
    }

    Beat head{idx, false, {}};
    take_tail(head, idx);
    if (empty_block || whole.insts.empty()) {
      head.block_end = true;
      beats_.push_back(head);
      return;
    }
    size_t at = 0;
    size_t first_beat = beats_.size();
    while (at < whole.insts.size()) {
      Beat beat{idx, false, {}};
      if (at == 0) beat = head;
      unsigned take = 1 + rng_.below(max_beat_ - beat.insts.size());
      for (unsigned n = 0; n < take && at < whole.insts.size(); ++n) beat.insts.push_back(whole.insts[at++]);
      beat.block_end = at == whole.insts.size();
      beats_.push_back(beat);
    }
    count_split_pairs(first_beat);
  }

  // move the last instruction of the previous block, still waiting whole at the back of the beats,
  // to lane 0 of this block's first beat, as align sends an instruction that straddles into it
  void take_tail(Beat &head, unsigned idx) {
    if (beats_.empty() || max_beat_ < 2 || !rng_.chance(30)) return;
    Beat &back = beats_.back();
    if (!back.block_end || back.tail || back.insts.empty() || back.insts.back().fault) return;
    unsigned back_idx = (idx + kFtqDepth - 1) % kFtqDepth;
    if (back.idx != back_idx) return;
    Inst straddler = back.insts.back();
    if (back.insts.size() >= 2) {
      const Inst &before = back.insts[back.insts.size() - 2];
      RefUop first, second, fused;
      if (!before.fault && ref_decode(before.pc, before.bits, first) &&
          ref_decode(straddler.pc, straddler.bits, second) && ref_fuse(first, second, fused))
        ++tail_fused_;
    }
    back.insts.pop_back();
    if (back.insts.empty()) {
      beats_.pop_back();
      if (!beats_.empty() && beats_.back().idx == back.idx) beats_.back().block_end = false;
    } else {
      back.block_end = false;
    }
    head.tail = true;
    head.tail_idx = back_idx;
    head.insts.push_back(straddler);
    ++tails_;
  }

  // fused pairs whose ADDI starts the next beat of their block
  void count_split_pairs(size_t first_beat) {
    for (size_t b = first_beat + 1; b < beats_.size(); ++b) {
      const Inst &x = beats_[b - 1].insts.back();
      const Inst &y = beats_[b].insts.front();
      RefUop first, second, fused;
      if (x.fault || y.fault) continue;
      if (ref_decode(x.pc, x.bits, first) && ref_decode(y.pc, y.bits, second) && ref_fuse(first, second, fused))
        ++fused_split_;
    }
  }

  RefUop seen_uop(unsigned slot) {
    RefUop u{};
    u.pc = sext41(get_bits(top_->out_pc_o, slot * 41, 41));
    u.instr = uint32_t(get_bits(top_->out_instr_o, slot * 32, 32));
    u.einstr = uint32_t(get_bits(top_->out_einstr_o, slot * 32, 32));
    u.instr2 = uint32_t(get_bits(top_->out_instr2_o, slot * 32, 32));
    u.rvc = get_bits(top_->out_rvc_o, slot, 1);
    u.fused = get_bits(top_->out_fused_o, slot, 1);
    u.fu = unsigned(get_bits(top_->out_fu_o, slot * 4, 4));
    u.br = unsigned(get_bits(top_->out_br_o, slot * 3, 3));
    u.rd = unsigned(get_bits(top_->out_rd_o, slot * 5, 5));
    u.rd_v = get_bits(top_->out_rd_v_o, slot, 1);
    u.rd_fp = get_bits(top_->out_rd_fp_o, slot, 1);
    u.rs1 = unsigned(get_bits(top_->out_rs1_o, slot * 5, 5));
    u.rs1_v = get_bits(top_->out_rs1_v_o, slot, 1);
    u.rs1_fp = get_bits(top_->out_rs1_fp_o, slot, 1);
    u.rs2 = unsigned(get_bits(top_->out_rs2_o, slot * 5, 5));
    u.rs2_v = get_bits(top_->out_rs2_v_o, slot, 1);
    u.rs2_fp = get_bits(top_->out_rs2_fp_o, slot, 1);
    u.rs3 = unsigned(get_bits(top_->out_rs3_o, slot * 5, 5));
    u.rs3_v = get_bits(top_->out_rs3_v_o, slot, 1);
    u.imm = get_bits(top_->out_imm_o, slot * 64, 64);
    u.fault = get_bits(top_->out_fault_o, slot, 1);
    u.cause = unsigned(get_bits(top_->out_cause_o, slot * 5, 5));
    u.tval = get_bits(top_->out_tval_o, slot * 64, 64);
    return u;
  }

  void check_output() {
    if (expected_.empty()) {
      fail_plain("output beat with no block expected");
      return;
    }
    ExpectedBlock &block = expected_.front();
    unsigned beat_idx = unsigned(top_->out_ftq_idx_o);
    if (beat_idx != block.idx) {
      char text[96];
      std::snprintf(text, sizeof text, "beat ftq_idx expected %u seen %u", block.idx, beat_idx);
      fail_plain(text);
    }
    for (unsigned slot = 0; slot < kQueueWidth; ++slot) {
      if (!get_bits(top_->out_uop_v_o, slot, 1)) continue;
      if (block.uops.empty()) {
        fail_plain("extra micro-op " + ref_format(seen_uop(slot)));
        continue;
      }
      Expected e = block.uops.front();
      block.uops.pop_front();
      RefUop seen = seen_uop(slot);
      std::string diff = ref_diff(e.uop, seen);
      char text[256];
      auto mismatch = [&](const char *name, uint64_t expected, uint64_t got) {
        if (expected == got) return;
        std::snprintf(text, sizeof text, "%s%s exp 0x%" PRIx64 " seen 0x%" PRIx64, diff.empty() ? "" : ", ",
                      name, expected, got);
        diff += text;
      };
      mismatch("ftq_idx", block.idx, get_bits(top_->out_uop_ftq_idx_o, slot * 6, 6));
      mismatch("offset", e.offset, get_bits(top_->out_offset_o, slot * 4, 4));
      mismatch("last", e.last, get_bits(top_->out_last_o, slot, 1));
      mismatch("pred_taken", e.pred_taken, get_bits(top_->out_pred_taken_o, slot, 1));
      mismatch("pred_target", e.pred_target & mask(41), get_bits(top_->out_pred_target_o, slot * 41, 41));
      if (!diff.empty()) {
        std::snprintf(text, sizeof text, "block %u offset %u bits %08x: ", block.idx, e.offset, e.bits);
        fail_plain(std::string(text) + diff);
      }
      ++uops_checked_;
      if (e.uop.fused) ++fused_;
      if (e.uop.fault && e.uop.cause == CAUSE_ILLEGAL) ++illegal_;
    }
    if (top_->out_block_end_o) {
      if (!block.uops.empty()) {
        char text[96];
        std::snprintf(text, sizeof text, "block %u ended with %zu micro-ops missing", block.idx, block.uops.size());
        fail_plain(text);
      }
      expected_.pop_front();
    }
    last_progress_ = cycle_;
  }

  void drive_beat(const Beat &beat) {
    top_->in_valid_i = 1;
    top_->in_ftq_idx_i = beat.idx;
    top_->in_block_end_i = beat.block_end;
    top_->in_tail_i = beat.tail;
    top_->in_tail_idx_i = beat.tail_idx;
    top_->in_inst_v_i = 0;
    for (unsigned slot = 0; slot < kDecodeWidth; ++slot) {
      Inst in{};
      bool valid = slot < beat.insts.size();
      if (valid) in = beat.insts[slot];
      set_bits(top_->in_inst_v_i, slot, 1, valid);
      set_bits(top_->in_pc_i, slot * 41, 41, in.pc);
      set_bits(top_->in_bits_i, slot * 32, 32, in.bits);
      set_bits(top_->in_rvc_i, slot, 1, in.rvc);
      set_bits(top_->in_offset_i, slot * 4, 4, in.offset);
      set_bits(top_->in_last_i, slot, 1, in.last);
      set_bits(top_->in_pred_taken_i, slot, 1, in.last && in.pred_taken);
      set_bits(top_->in_pred_target_i, slot * 41, 41, in.last ? in.pred_target : 0);
      set_bits(top_->in_fault_i, slot, 1, in.fault);
      set_bits(top_->in_cause_i, slot * 5, 5, in.cause);
      set_bits(top_->in_tval_i, slot * 64, 64, in.tval);
    }
  }

  // one cycle: offer the next beat, take output, clock
  void step(bool redirect = false) {
    clear_inputs();
    top_->out_ready_i = rng_.chance(out_ready_percent_);
    bool offer = !redirect && !beats_.empty() && rng_.chance(in_valid_percent_);
    if (offer) drive_beat(beats_.front());
    top_->redirect_valid_i = redirect;
    top_->eval();
    if (!redirect && top_->out_valid_o && top_->out_ready_i) check_output();
    if (offer && top_->in_ready_o) {
      if (beats_.front().tail) last_tail_cycle_ = cycle_;
      beats_.pop_front();
    }
    tick();
    if (redirect) {
      beats_.clear();
      expected_.clear();
      last_progress_ = cycle_;
    }
    if (!expected_.empty() && cycle_ - last_progress_ > kHangCycles) {
      fail_plain("no output for " + std::to_string(kHangCycles) + " cycles with blocks expected");
      expected_.clear();
      beats_.clear();
    }
  }

  void drain(const char *name) {
    uint64_t start = cycle_;
    while ((!beats_.empty() || !expected_.empty()) && errors_ < 50) {
      step();
      if (cycle_ - start > 1000000) {
        fail_plain(std::string("drain of ") + name + " did not finish");
        break;
      }
    }
  }

  void feed(size_t limit) {
    while (beats_.size() > limit && errors_ < 50) step();
  }

  void phase_knobs() {
    out_ready_percent_ = rng_.chance(50) ? 100 : 40 + rng_.below(60);
    in_valid_percent_ = rng_.chance(50) ? 100 : 50 + rng_.below(50);
    max_beat_ = rng_.chance(50) ? kDecodeWidth : 1 + rng_.below(kDecodeWidth);
  }

  // gather sources into blocks of at most 16 parcels, ending a block at an illegal instruction or fault
  void emit(std::vector<Source> &pending, const Source &source, bool faults, bool cut = false) {
    unsigned parcels = 0;
    for (const Source &s : pending) parcels += s.rvc ? 1 : 2;
    if (parcels >= 16) {
      add_block(pending);
      pending.clear();
    }
    pending.push_back(source);
    if (faults) {
      add_block(pending);
      pending.clear();
      fault_barrier();
    } else if (cut || rng_.chance(8)) {
      add_block(pending);
      pending.clear();
    }
    feed(64);
  }

  // a fault micro-op stops the path until the back end redirects, so a younger block offered
  // meanwhile must produce nothing
  void fault_barrier() {
    if (rng_.chance(30)) {
      Source filler{0x00000013u, false, false, 0, 0};
      add_block({filler, filler}, false, false);
    }
    uint64_t start = cycle_;
    while (!expected_.empty() && errors_ < 50 && cycle_ - start < 4 * kHangCycles) step();
    for (unsigned n = 0; n < 8; ++n) step();
    step(true);
    ++fault_redirects_;
  }

  bool is_legal(uint32_t bits) {
    RefUop u;
    return ref_decode(0x80000000ull, bits, u);
  }

  void test_rvc_all() {
    test_ = "rvc_all";
    phase_knobs();
    std::vector<Source> pending;
    for (uint32_t half = 0; half < 0x10000; ++half) {
      if ((half & 3) == 3) continue;
      Source s{half, true, false, 0, 0};
      emit(pending, s, !is_legal(half));
      if (half % 8192 == 0) phase_knobs();
    }
    if (!pending.empty()) add_block(pending);
    drain(test_.c_str());
  }

  uint32_t structured_word() {
    static const uint32_t opcodes[] = {0x03, 0x07, 0x0f, 0x13, 0x17, 0x1b, 0x23, 0x27, 0x2f, 0x33, 0x37,
                                       0x3b, 0x43, 0x47, 0x4b, 0x4f, 0x53, 0x63, 0x67, 0x6f, 0x73};
    static const uint32_t funct7[] = {0x00, 0x20, 0x01, 0x04, 0x05, 0x08, 0x09, 0x0c, 0x0d, 0x10, 0x11,
                                      0x14, 0x15, 0x21, 0x2c, 0x2d, 0x50, 0x51, 0x60, 0x61, 0x68, 0x69,
                                      0x70, 0x71, 0x78, 0x79};
    static const uint32_t system[] = {0x00000073, 0x00100073, 0x30200073, 0x10200073, 0x10500073};
    uint32_t word = uint32_t(rng_.next());
    uint32_t opcode = opcodes[rng_.below(sizeof opcodes / sizeof opcodes[0])];
    word = (word & ~0x7fu) | opcode;
    if (rng_.chance(60)) word = (word & 0x01ffffffu) | (funct7[rng_.below(sizeof funct7 / sizeof funct7[0])] << 25);
    if (opcode == 0x2f && rng_.chance(60)) {
      static const uint32_t funct5[] = {0x00, 0x01, 0x02, 0x03, 0x04, 0x08, 0x0c, 0x10, 0x14, 0x18, 0x1c};
      word = (word & 0x07ffffffu) | (funct5[rng_.below(11)] << 27);
      word = (word & ~0x7000u) | ((rng_.chance(50) ? 2u : 3u) << 12);
    }
    if (opcode == 0x73 && rng_.chance(30)) word = system[rng_.below(5)];
    if (opcode == 0x73 && rng_.chance(10)) word = 0x12000073u | (rng_.below(32) << 15) | (rng_.below(32) << 20);
    return word;
  }

  void test_rv32_random(unsigned count) {
    test_ = "rv32_random";
    phase_knobs();
    std::vector<Source> pending;
    for (unsigned n = 0; n < count; ++n) {
      uint32_t word = rng_.chance(50) ? (uint32_t(rng_.next()) | 3u) : structured_word();
      Source s{word, false, false, 0, 0};
      if (rng_.chance(25)) {
        uint32_t half = uint32_t(rng_.next()) & 0xffffu;
        if ((half & 3) == 3) half &= ~1u;
        s = Source{half, true, false, 0, 0};
      }
      emit(pending, s, !is_legal(s.bits));
      if (n % 20000 == 0) phase_knobs();
    }
    if (!pending.empty()) add_block(pending);
    drain(test_.c_str());
  }

  uint32_t enc_u(uint32_t op, unsigned rd) { return (uint32_t(rng_.next()) & 0xfffff000u) | (rd << 7) | op; }

  uint32_t enc_i(uint32_t op, uint32_t f3, unsigned rd, unsigned rs1) {
    return (uint32_t(rng_.next()) & 0xfff00000u) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
  }

  void test_fusion(unsigned count) {
    test_ = "fusion";
    phase_knobs();
    std::vector<Source> pending;
    for (unsigned n = 0; n < count; ++n) {
      unsigned rd = rng_.chance(5) ? 0 : 1 + rng_.below(31);
      uint32_t first = enc_u(rng_.chance(50) ? 0x37 : 0x17, rd);
      unsigned add_rd = rd;
      unsigned add_rs1 = rd;
      uint32_t add_f3 = 0;
      uint32_t add_op = 0x13;
      bool rvc_second = false;
      switch (rng_.below(10)) {
        case 0: add_rd = rng_.below(32); break;
        case 1: add_rs1 = rng_.below(32); break;
        case 2: add_op = 0x1b; break;
        case 3: add_f3 = 1 + rng_.below(7); break;
        case 4: rvc_second = true; break;
        default: break;
      }
      Source a{first, false, false, 0, 0};
      Source b{enc_i(add_op, add_f3, add_rd, add_rs1), false, false, 0, 0};
      if (rvc_second) b = Source{uint32_t(0x0001u | ((rd & 31u) << 7) | (uint32_t(rng_.below(32)) << 2)), true, false,
                                 0, 0};

      // a pair split by the end of a block must stay apart
      if (rng_.chance(10) && !pending.empty()) {
        add_block(pending);
        pending.clear();
      }
      bool cut_between = rng_.chance(8);
      emit(pending, a, false, cut_between);
      emit(pending, b, !is_legal(b.bits));
      if (rng_.chance(30)) {
        Source filler{structured_word(), false, false, 0, 0};
        emit(pending, filler, !is_legal(filler.bits));
      }
      if (n % 5000 == 0) phase_knobs();
    }
    if (!pending.empty()) add_block(pending);
    drain(test_.c_str());
  }

  void test_fault(unsigned count) {
    test_ = "fault";
    phase_knobs();
    std::vector<Source> pending;
    for (unsigned n = 0; n < count; ++n) {
      unsigned before = rng_.below(4);
      for (unsigned k = 0; k < before; ++k) {
        Source s{structured_word(), false, false, 0, 0};
        if (!is_legal(s.bits)) s = Source{0x00000013u, false, false, 0, 0};
        emit(pending, s, false);
      }
      Source fault{uint32_t(rng_.next()), false, true, rng_.chance(50) ? 1u : 12u, rng_.next()};
      emit(pending, fault, true);
      if (rng_.chance(10)) add_block({}, true);
    }
    if (!pending.empty()) add_block(pending);
    drain(test_.c_str());
  }

  // a redirect up to two cycles after a beat with a straddler, while the rest of its group may
  // still wait in the decoder
  void test_tail_redirect(unsigned count) {
    test_ = "tail_redirect";
    for (unsigned n = 0; n < count && errors_ < 50; ++n) {
      phase_knobs();
      if (max_beat_ < 2) max_beat_ = kDecodeWidth;
      unsigned blocks = 2 + rng_.below(3);
      for (unsigned b = 0; b < blocks; ++b) {
        std::vector<Source> sources;
        unsigned parcels = 0;
        unsigned size = 1 + rng_.below(10);
        for (unsigned k = 0; k < size && parcels < 15; ++k) {
          unsigned rd = 1 + rng_.below(31);
          Source s{enc_i(0x13, 0, rd, rng_.below(32)), false, false, 0, 0};
          if (rng_.chance(15)) s = Source{enc_u(0x37, rd), false, false, 0, 0};
          if (rng_.chance(40)) s = Source{0x0001u | (rd << 7) | (uint32_t(1 + rng_.below(31)) << 2), true, false, 0, 0};
          parcels += s.rvc ? 1 : 2;
          sources.push_back(s);
        }
        add_block(sources);
      }
      uint64_t start = cycle_;
      uint64_t seen = tails_ != 0 ? last_tail_cycle_ : ~0ull;
      while (!beats_.empty() && last_tail_cycle_ == seen && cycle_ - start < 100) step();
      bool tail_taken = last_tail_cycle_ != seen && tails_ != 0;
      unsigned wait = rng_.below(3);
      for (unsigned k = 0; k < wait; ++k) step();
      bool busy = !expected_.empty();
      step(true);
      if (busy) ++redirects_;
      if (busy && tail_taken) ++tail_redirects_;
    }
    drain(test_.c_str());
  }

  void test_redirect(unsigned count) {
    test_ = "redirect";
    phase_knobs();
    std::vector<Source> pending;
    for (unsigned n = 0; n < count && errors_ < 50; ++n) {
      Source s{structured_word(), false, false, 0, 0};
      if (rng_.chance(20)) s = Source{uint32_t(rng_.next()) & 0xfffcu, true, false, 0, 0};
      emit(pending, s, !is_legal(s.bits));
      if (rng_.chance(2)) {
        pending.clear();
        bool busy = !expected_.empty();
        if (rng_.chance(85)) {
          step(true);
          if (busy) ++redirects_;
        } else {
          std::string saved = test_;
          test_ = "reset_in_traffic";
          reset(1 + rng_.below(3));
          test_ = saved;
        }
      }
      if (n % 4000 == 0) phase_knobs();
    }
    if (!pending.empty()) add_block(pending);
    drain(test_.c_str());
  }
};

}  // namespace

int main(int argc, char **argv) {
  unsigned seed = 1;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+seed=", 6) == 0) seed = unsigned(std::strtoul(argv[i] + 6, nullptr, 10));
  }
  Bench bench(seed);
  return bench.run();
}
