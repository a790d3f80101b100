#include "progen.h"

#include <sys/stat.h>
#include <sys/wait.h>

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <sstream>
#include <string>
#include <vector>

namespace {

class Rng {
 public:
  // hash the seed so that neighboring seeds do not share a shifted stream
  explicit Rng(uint64_t seed) : state_(seed) {
    state_ = next() ^ 0x2545f4914f6cdd1dull;
    state_ = next();
  }

  uint64_t next() {
    uint64_t z = (state_ += 0x9e3779b97f4a7c15ull);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
    return z ^ (z >> 31);
  }
  unsigned below(unsigned n) { return unsigned(next() % n); }
  int range(int lo, int hi) { return lo + int(below(unsigned(hi - lo + 1))); }
  bool chance(unsigned percent) { return below(100) < percent; }
  template <typename T>
  const T &pick(const std::vector<T> &v) {
    return v[below(unsigned(v.size()))];
  }

 private:
  uint64_t state_;
};

enum class Mode { kMachine, kSupervisor, kUser };

enum class Pages { kGiga, kMega, kKilo };

enum class Feature {
  kAlu,
  kForward,
  kLoop,
  kCall,
  kIndirectCall,
  kJumpTable,
  kRecursion,
  kSelfModify,
  kStraddle,
  kIllegal,
  kContext,
  kSupervisor,
  kUser,
};

struct Scope {
  Mode mode = Mode::kMachine;
  bool outer_busy = false;
  bool inner_busy = false;
  bool shared = false;
  int depth = 0;

  // user pages and shared functions never touch data
  bool memory() const { return mode != Mode::kUser && !shared; }
};

// sv39 windows onto the 2 MiB image at 0x80000000
constexpr uint64_t kImageBase = 0x80000000ull;
constexpr int64_t kSuperMega = 0x00200000ll - 0x80000000ll;
constexpr int64_t kSuperKilo = 0x00400000ll - 0x80000000ll;
constexpr int64_t kUserKilo = 0x00600000ll - 0x80000000ll;
constexpr int64_t kUserMega = 0x00800000ll - 0x80000000ll;
constexpr int64_t kUserGiga = -0x40000000ll;
constexpr uint64_t kSuperLeaf = 0xcf;
constexpr uint64_t kUserLeaf = 0xdf;
constexpr long kCodeLimit = 1536 * 1024;

int64_t window_delta(Mode mode, Pages pages) {
  if (mode == Mode::kSupervisor) {
    if (pages == Pages::kGiga) return 0;
    return pages == Pages::kMega ? kSuperMega : kSuperKilo;
  }
  if (pages == Pages::kGiga) return kUserGiga;
  return pages == Pages::kMega ? kUserMega : kUserKilo;
}

std::string x(unsigned r) { return "x" + std::to_string(r); }

std::string hex(uint64_t v) {
  char buf[24];
  snprintf(buf, sizeof buf, "0x%llx", (unsigned long long)v);
  return buf;
}

class Generator {
 public:
  Generator(unsigned n_instr, unsigned seed) : rng_(seed), budget_(long(n_instr)) {}

  std::string build();

 private:
  // text output
  void line(std::ostringstream &o, const std::string &s, long bytes = 4) {
    o << "  " << s << "\n";
    code_bytes_ += bytes;
  }
  void label(std::ostringstream &o, const std::string &name) { o << name << ":\n"; }
  std::string fresh(const char *stem) { return std::string(".L") + stem + std::to_string(label_++); }
  void wide(std::ostringstream &o, const std::string &s) {
    o << "  .option push\n  .option norvc\n";
    line(o, s);
    o << "  .option pop\n";
  }

  // registers: x8 to x15 compress, x16 to x27 do not
  unsigned reg() { return rng_.chance(60) ? 8 + rng_.below(8) : 16 + rng_.below(12); }
  unsigned freg() { return rng_.below(8); }

  long alu(std::ostringstream &o, const Scope &s, bool memory);
  long alu_run(std::ostringstream &o, const Scope &s, int count, bool memory);
  long wide_alu(std::ostringstream &o);
  long segment(std::ostringstream &o, Scope s, Feature f);
  long any(std::ostringstream &o, const Scope &s);
  long forward(std::ostringstream &o, const Scope &s);
  long loop(std::ostringstream &o, const Scope &s);
  long call(std::ostringstream &o, const Scope &s);
  long indirect_call(std::ostringstream &o, const Scope &s);
  long jump_table(std::ostringstream &o, const Scope &s);
  long recursion(std::ostringstream &o, const Scope &s);
  long self_modify(std::ostringstream &o, const Scope &s);
  long straddle(std::ostringstream &o, const Scope &s);
  long illegal(std::ostringstream &o, const Scope &s);
  long context(std::ostringstream &o, const Scope &s);
  long privileged(std::ostringstream &o, Mode mode);
  long body(std::ostringstream &o, const Scope &s, long share);

  void functions();
  std::string prologue();
  std::string trap_handler();
  std::string data();

  Rng rng_;
  long budget_;
  long code_bytes_ = 0;
  unsigned label_ = 0;
  unsigned page_straddles_ = 0;
  std::ostringstream funcs_;
  std::vector<std::string> leaves_;
  std::vector<std::string> alt_leaves_;
  std::vector<std::string> mids_;
  std::vector<long> leaf_cost_;
};

long Generator::alu(std::ostringstream &o, const Scope &s, bool memory) {
  static const std::vector<std::string> rops = {"add", "sub", "and", "or", "xor", "sll", "srl", "sra", "slt",
                                                "sltu", "addw", "subw", "sllw", "srlw", "sraw"};
  static const std::vector<std::string> mops = {"mul",  "mulh",  "mulhu", "mulhsu", "mulw", "div",  "divu",
                                                "rem",  "remu",  "divw",  "divuw",  "remw", "remuw"};
  static const std::vector<std::string> iops = {"addi", "andi", "ori", "xori", "slti", "sltiu", "addiw"};
  unsigned rd = reg();
  unsigned a = rng_.chance(40) ? rd : reg();
  unsigned b = reg();
  unsigned kind = rng_.below(100);
  if (kind < 28) {
    line(o, rng_.pick(rops) + " " + x(rd) + ", " + x(a) + ", " + x(b));
    return 1;
  }
  if (kind < 50) {
    if (rng_.chance(25)) {
      line(o, "li " + x(rd) + ", " + std::to_string(rng_.range(-32, 31)));
    } else if (rng_.chance(20)) {
      line(o, "mv " + x(rd) + ", " + x(b));
    } else if (rng_.chance(30)) {
      static const std::vector<std::string> shifts = {"slli", "srli", "srai"};
      line(o, rng_.pick(shifts) + " " + x(rd) + ", " + x(a) + ", " + std::to_string(rng_.range(1, 63)));
    } else {
      int imm = rng_.chance(50) ? rng_.range(-32, 31) : rng_.range(-2048, 2047);
      line(o, rng_.pick(iops) + " " + x(rd) + ", " + x(a) + ", " + std::to_string(imm));
    }
    return 1;
  }
  if (kind < 60) {
    // lui or auipc followed by addi of the same register
    std::string head = rng_.chance(50) ? "lui " : "auipc ";
    std::string pair = head + x(rd) + ", " + hex(rng_.below(1u << 20));
    std::string tail = "addi " + x(rd) + ", " + x(rd) + ", " + std::to_string(rng_.range(-2048, 2047));
    if (rng_.chance(70)) {
      wide(o, pair);
      wide(o, tail);
    } else {
      line(o, pair);
      line(o, tail);
    }
    return 2;
  }
  if (kind < 64) {
    line(o, (rng_.chance(50) ? "lui " : "auipc ") + x(rd) + ", " + hex(rng_.below(1u << 20)));
    return 1;
  }
  if (kind < 72) {
    line(o, rng_.pick(mops) + " " + x(rd) + ", " + x(a) + ", " + x(b));
    return 1;
  }
  if (kind < 86 && memory) {
    static const std::vector<std::pair<std::string, int>> loads = {
        {"ld", 8}, {"lw", 4}, {"lwu", 4}, {"lh", 2}, {"lhu", 2}, {"lb", 1}, {"lbu", 1}};
    static const std::vector<std::pair<std::string, int>> stores = {{"sd", 8}, {"sw", 4}, {"sh", 2}, {"sb", 1}};
    bool stack = rng_.chance(30);
    bool load = rng_.chance(55);
    const auto &op = load ? rng_.pick(loads) : rng_.pick(stores);
    int limit = stack ? 504 : 4032;
    int offset = rng_.range(0, limit / op.second) * op.second - (stack ? 0 : 2048);
    std::string base = stack ? "(x2)" : "(x3)";
    if (load)
      line(o, op.first + " " + x(rd) + ", " + std::to_string(offset) + base);
    else
      line(o, op.first + " " + x(b) + ", " + std::to_string(offset) + base);
    return 1;
  }
  if (kind < 89 && memory && s.mode == Mode::kMachine) {
    if (rng_.chance(50)) {
      line(o, rng_.pick(std::vector<std::string>{"amoadd.d", "amoswap.w", "amoor.d", "amomaxu.w"}) + " " + x(rd) +
                  ", " + x(b) + ", (x3)");
      return 1;
    }
    line(o, "lr.d " + x(rd) + ", (x3)");
    line(o, "sc.d " + x(a) + ", " + x(b) + ", (x3)");
    return 2;
  }
  if (kind < 95) {
    std::string f1 = "f" + std::to_string(freg()), f2 = "f" + std::to_string(freg()),
                f3 = "f" + std::to_string(freg());
    switch (rng_.below(7)) {
      case 0: line(o, "fmv.d.x " + f1 + ", " + x(a)); break;
      case 1: line(o, "fadd.d " + f1 + ", " + f2 + ", " + f3); break;
      case 2: line(o, "fmul.s " + f1 + ", " + f2 + ", " + f3); break;
      case 3: line(o, "fcvt.l.d " + x(rd) + ", " + f2 + ", rtz"); break;
      case 4: line(o, "feq.d " + x(rd) + ", " + f2 + ", " + f3); break;
      case 5: line(o, "fmadd.d " + f1 + ", " + f2 + ", " + f3 + ", " + f1); break;
      default: line(o, "fmv.x.d " + x(rd) + ", " + f2); break;
    }
    return 1;
  }
  if (kind < 97 && s.memory()) {
    line(o, std::string("csrr ") + x(rd) + (s.mode == Mode::kMachine ? ", mstatus" : ", sstatus"));
    return 1;
  }
  line(o, "nop");
  return 1;
}

long Generator::alu_run(std::ostringstream &o, const Scope &s, int count, bool memory) {
  long n = 0;
  for (int i = 0; i < count; i++) n += alu(o, s, memory);
  return n;
}

long Generator::wide_alu(std::ostringstream &o) {
  static const std::vector<std::string> ops = {"add", "xor", "or", "sub", "sltu", "addw"};
  wide(o, rng_.pick(ops) + " " + x(reg()) + ", " + x(reg()) + ", " + x(reg()));
  return 1;
}

long Generator::forward(std::ostringstream &o, const Scope &s) {
  static const std::vector<std::string> ops = {"beq", "bne", "blt", "bge", "bltu", "bgeu"};
  std::string skip = fresh("skip");
  unsigned a = reg();
  if (rng_.chance(25) && a < 16)
    line(o, (rng_.chance(50) ? "beqz " : "bnez ") + x(a) + ", " + skip);
  else
    line(o, rng_.pick(ops) + " " + x(a) + ", " + x(reg()) + ", " + skip);
  long n = 1 + alu_run(o, s, rng_.range(1, 6), s.memory());
  label(o, skip);
  return n;
}

long Generator::body(std::ostringstream &o, const Scope &s, long share) {
  long n = 0;
  int parts = rng_.range(1, 4);
  for (int i = 0; i < parts && n < share; i++) n += any(o, s);
  return n;
}

long Generator::loop(std::ostringstream &o, const Scope &s) {
  if (s.outer_busy && s.inner_busy) return forward(o, s);
  Scope inner = s;
  unsigned counter = s.outer_busy ? 7 : 6;
  if (counter == 6)
    inner.outer_busy = true;
  else
    inner.inner_busy = true;
  inner.depth++;
  int trips = rng_.range(2, s.depth ? 4 : 12);
  std::string head = fresh("loop");
  line(o, "li " + x(counter) + ", " + std::to_string(trips));
  label(o, head);
  std::ostringstream inside;
  long n = body(inside, inner, std::max(8L, budget_ / 8 / trips));
  o << inside.str();
  line(o, "addi " + x(counter) + ", " + x(counter) + ", -1");
  line(o, "bnez " + x(counter) + ", " + head);
  return 1 + trips * (n + 2);
}

long Generator::call(std::ostringstream &o, const Scope &s) {
  (void)s;
  unsigned which = rng_.below(3);
  if (which == 0) {
    unsigned i = rng_.below(unsigned(leaves_.size()));
    line(o, "jal x1, " + leaves_[i]);
    return 1 + leaf_cost_[i];
  }
  if (which == 1) {
    line(o, "jal x5, " + rng_.pick(alt_leaves_));
    return 8;
  }
  line(o, "jal x1, " + rng_.pick(mids_));
  return 16;
}

long Generator::indirect_call(std::ostringstream &o, const Scope &s) {
  std::string table = fresh("calls");
  std::string after = fresh("after");
  unsigned entries = 4;
  line(o, "andi x28, " + x(reg()) + ", " + std::to_string(entries - 1));
  line(o, "slli x28, x28, 2");
  line(o, "la x29, " + table, 8);
  line(o, "add x28, x28, x29");
  line(o, "lw x28, 0(x28)");
  line(o, "add x28, x28, x29");
  bool alt = rng_.chance(30);
  line(o, alt ? "jalr x5, 0(x28)" : "jalr x1, 0(x28)");
  line(o, "j " + after);
  o << "  .balign 4\n" << table << ":\n";
  for (unsigned i = 0; i < entries; i++)
    o << "  .word " << (alt ? rng_.pick(alt_leaves_) : rng_.pick(leaves_)) << " - " << table << "\n";
  code_bytes_ += 4 * entries;
  label(o, after);
  (void)s;
  return 20;
}

long Generator::jump_table(std::ostringstream &o, const Scope &s) {
  std::string table = fresh("cases");
  std::string done = fresh("done");
  unsigned entries = 1u << rng_.range(1, 3);
  line(o, "andi x28, " + x(reg()) + ", " + std::to_string(entries - 1));
  line(o, "slli x28, x28, 2");
  line(o, "la x29, " + table, 8);
  line(o, "add x28, x28, x29");
  line(o, "lw x28, 0(x28)");
  line(o, "add x28, x28, x29");
  line(o, "jr x28");
  o << "  .balign 4\n" << table << ":\n";
  for (unsigned i = 0; i < entries; i++) o << "  .word " << table << "_" << i << " - " << table << "\n";
  code_bytes_ += 4 * entries;
  long worst = 0;
  for (unsigned i = 0; i < entries; i++) {
    label(o, table + "_" + std::to_string(i));
    worst = std::max(worst, alu_run(o, s, rng_.range(1, 5), s.memory()));
    line(o, "j " + done);
  }
  label(o, done);
  return 8 + worst;
}

long Generator::recursion(std::ostringstream &o, const Scope &s) {
  if (s.inner_busy || s.mode != Mode::kMachine) return call(o, s);
  std::string fn = fresh("recurse");
  std::string leave = fresh("unwind");
  Scope plain;
  label(funcs_, fn);
  line(funcs_, "addi x2, x2, -16");
  line(funcs_, "sd x1, 8(x2)");
  long each = 4 + alu_run(funcs_, plain, rng_.range(0, 3), false);
  line(funcs_, "addi x7, x7, -1");
  line(funcs_, "beqz x7, " + leave);
  line(funcs_, "jal x1, " + fn);
  label(funcs_, leave);
  each += 4 + alu_run(funcs_, plain, rng_.range(0, 2), false);
  line(funcs_, "ld x1, 8(x2)");
  line(funcs_, "addi x2, x2, 16");
  line(funcs_, "ret");
  int depth = rng_.range(41, 72);
  line(o, "li x7, " + std::to_string(depth));
  line(o, "jal x1, " + fn);
  return 2 + depth * each;
}

long Generator::self_modify(std::ostringstream &o, const Scope &s) {
  if (s.outer_busy || s.mode != Mode::kMachine) return forward(o, s);
  std::string head = fresh("smc");
  std::string site = fresh("site");
  int trips = rng_.range(3, 10);
  line(o, "li x6, " + std::to_string(trips));
  line(o, "la x30, " + site, 8);
  label(o, head);
  bool flip = rng_.chance(50);
  if (flip) {
    // beq x0, x0, +8 and bne x0, x0, +8 in turn
    line(o, "andi x28, x6, 1");
    line(o, "slli x28, x28, 12");
    line(o, "ori x28, x28, 0x463");
  } else {
    // addi x26, x26, trip count
    line(o, "slli x28, x6, 20");
    line(o, "li x29, 0xd0d13", 8);
    line(o, "or x28, x28, x29");
  }
  // the site is only parcel aligned, so it is written in halves
  line(o, "sh x28, 0(x30)");
  line(o, "srli x29, x28, 16");
  line(o, "sh x29, 2(x30)");
  line(o, "fence.i");
  label(o, site);
  if (flip) {
    o << "  .word 0x00000463\n";
    code_bytes_ += 4;
    wide_alu(o);
  } else {
    wide(o, "addi x26, x26, 0");
  }
  long n = alu_run(o, s, rng_.range(1, 4), true);
  line(o, "addi x6, x6, -1");
  line(o, "bnez x6, " + head);
  return 1 + trips * (n + 10);
}

long Generator::straddle(std::ostringstream &o, const Scope &s) {
  unsigned align = rng_.pick(std::vector<unsigned>{32, 64, 4096});
  if (align == 4096 && (page_straddles_ >= 48 || code_bytes_ > kCodeLimit - 64 * 1024)) align = 64;
  if (align == 4096) page_straddles_++;
  code_bytes_ += align;

  // loop whose 32-bit back edge starts two bytes before the boundary
  bool back_edge = !(s.outer_busy && s.inner_busy) && rng_.chance(35);
  if (back_edge) {
    unsigned counter = s.outer_busy ? 7 : 6;
    int count = rng_.range(1, 5);
    int trips = rng_.range(2, 8);
    std::string head = fresh("edge");
    long skip = ((long(align) - 2 - 4 * (count + 1)) % long(align) + long(align)) % long(align);
    line(o, "li " + x(counter) + ", " + std::to_string(trips));
    line(o, "j " + head);
    o << "  .balign " << align << "\n  .skip " << skip << "\n";
    label(o, head);
    for (int i = 0; i < count; i++) wide_alu(o);
    wide(o, "addi " + x(counter) + ", " + x(counter) + ", -1");
    wide(o, "bne " + x(counter) + ", x0, " + head);
    return 2 + trips * (count + 2);
  }

  std::string spot = fresh("straddle");
  line(o, "j " + spot);
  o << "  .balign " << align << "\n  .skip " << align - 2 << "\n";
  label(o, spot);
  switch (rng_.below(6)) {
    case 0: {
      std::string skip = fresh("over");
      wide(o, "bne " + x(reg()) + ", " + x(reg()) + ", " + skip);
      long n = alu_run(o, s, rng_.range(1, 3), s.memory());
      label(o, skip);
      return 2 + n;
    }
    case 1: {
      std::string skip = fresh("over");
      wide(o, "jal x0, " + skip);
      alu_run(o, s, 2, false);
      label(o, skip);
      return 2;
    }
    case 2: {
      unsigned i = rng_.below(unsigned(leaves_.size()));
      wide(o, "jal x1, " + leaves_[i]);
      return 2 + leaf_cost_[i];
    }
    case 3:
      o << "  .word 0x0000000b\n";
      code_bytes_ += 4;
      return 4;
    case 4:
      if (s.memory()) {
        wide(o, "ld " + x(reg()) + ", 8(x3)");
        return 2;
      }
      return 1 + wide_alu(o);
    default:
      return 1 + wide_alu(o);
  }
}

long Generator::illegal(std::ostringstream &o, const Scope &s) {
  (void)s;
  static const std::vector<std::string> encodings = {
      ".word 0x00000000",  // all-zero parcels
      ".hword 0x0000",     // c.addi4spn with a zero immediate
      ".hword 0x6501",     // c.lui x10 with a zero immediate
      ".hword 0x6101",     // c.addi16sp with a zero immediate
      ".hword 0x4002",     // c.lwsp x0
      ".hword 0x6002",     // c.ldsp x0
      ".hword 0x8002",     // c.jr x0
      ".word 0x0000000b",  // custom-0
  };
  std::string enc = rng_.pick(encodings);
  o << "  " << enc << "\n";
  code_bytes_ += 4;
  return enc.find("00000000") != std::string::npos ? 8 : 4;
}

long Generator::context(std::ostringstream &o, const Scope &s) {
  if (s.mode == Mode::kUser) return illegal(o, s);
  if (s.mode == Mode::kSupervisor) {
    switch (rng_.below(3)) {
      case 0:
        line(o, "ld x28, 2040(x3)");
        line(o, "csrw satp, x28");
        line(o, "sfence.vma x0, x0");
        return 3;
      case 1:
        line(o, "sfence.vma " + x(reg()) + ", x0");
        return 1;
      default:
        line(o, "sfence.vma x0, " + x(reg()));
        return 1;
    }
  }
  switch (rng_.below(5)) {
    case 0:
      line(o, "li x28, " + hex(rng_.below(1u << 26) | 0x1ff));
      line(o, "csrw pmpaddr1, x28");
      line(o, "li x28, 0x181f");
      line(o, "csrw pmpcfg0, x28");
      return 4;
    case 1: {
      std::string next = fresh("xret");
      line(o, "la x28, " + next, 8);
      line(o, "csrw mepc, x28");
      line(o, "li x28, 0x1800");
      line(o, "csrs mstatus, x28");
      line(o, "mret");
      label(o, next);
      return 6;
    }
    case 2:
      line(o, "ld x28, 2040(x3)");
      line(o, "csrw satp, x28");
      line(o, "csrw satp, x0");
      return 3;
    case 3:
      line(o, "sfence.vma " + x(reg()) + ", " + x(reg()));
      return 1;
    default:
      line(o, "fence.i");
      return 1;
  }
}

long Generator::privileged(std::ostringstream &o, Mode mode) {
  Pages pages = Pages(rng_.below(3));
  std::string entry = fresh("enter");
  std::string resume = fresh("resume");
  unsigned asid = rng_.below(1u << 16);

  line(o, "la x28, " + entry, 8);
  line(o, "li x29, " + std::to_string(window_delta(mode, pages)), 8);
  line(o, "add x28, x28, x29");
  line(o, "csrw mepc, x28");
  line(o, "la x28, " + resume, 8);
  line(o, "la x29, resume_addr", 8);
  line(o, "sd x28, 0(x29)");
  line(o, "la x28, pt_root", 8);
  line(o, "srli x28, x28, 12");
  line(o, "li x29, " + hex((uint64_t(8) << 60) | (uint64_t(asid) << 44)), 8);
  line(o, "or x28, x28, x29");
  line(o, "csrw satp, x28");
  line(o, "sfence.vma x0, x0");
  line(o, "li x28, 0x1800");
  line(o, "csrc mstatus, x28");
  if (mode == Mode::kSupervisor) {
    line(o, "li x28, 0x800");
    line(o, "csrs mstatus, x28");
  }
  line(o, "mret");
  label(o, entry);

  Scope s;
  s.mode = mode;
  long share = std::max(40L, budget_ / 6);
  long n = 20 + body(o, s, share);

  // supervisor code may drop to user mode with sret
  if (mode == Mode::kSupervisor && rng_.chance(40)) {
    Pages user_pages = Pages(rng_.below(3));
    std::string user = fresh("user");
    line(o, "la x28, " + user, 8);
    line(o, "li x29, " + std::to_string(window_delta(Mode::kUser, user_pages) - window_delta(mode, pages)), 8);
    line(o, "add x28, x28, x29");
    line(o, "csrw sepc, x28");
    line(o, "li x29, 0x100");
    line(o, "csrc sstatus, x29");
    line(o, "sret");
    label(o, user);
    Scope u;
    u.mode = Mode::kUser;
    n += 8 + body(o, u, share / 2);
  }
  line(o, "ecall");
  label(o, resume);
  if (rng_.chance(50)) line(o, "csrw satp, x0");
  return n;
}

long Generator::segment(std::ostringstream &o, Scope s, Feature f) {
  switch (f) {
    case Feature::kAlu: return alu_run(o, s, rng_.range(3, 16), s.memory());
    case Feature::kForward: return forward(o, s);
    case Feature::kLoop: return loop(o, s);
    case Feature::kCall: return call(o, s);
    case Feature::kIndirectCall: return indirect_call(o, s);
    case Feature::kJumpTable: return jump_table(o, s);
    case Feature::kRecursion: return recursion(o, s);
    case Feature::kSelfModify: return self_modify(o, s);
    case Feature::kStraddle: return straddle(o, s);
    case Feature::kIllegal: return illegal(o, s);
    case Feature::kContext: return context(o, s);
    case Feature::kSupervisor: return s.depth ? forward(o, s) : privileged(o, Mode::kSupervisor);
    case Feature::kUser: return s.depth ? forward(o, s) : privileged(o, Mode::kUser);
  }
  return 0;
}

long Generator::any(std::ostringstream &o, const Scope &s) {
  static const std::vector<std::pair<Feature, unsigned>> weights = {
      {Feature::kAlu, 30},        {Feature::kForward, 14}, {Feature::kLoop, 6},     {Feature::kCall, 8},
      {Feature::kIndirectCall, 3}, {Feature::kJumpTable, 4}, {Feature::kStraddle, 6}, {Feature::kIllegal, 2},
      {Feature::kContext, 2},
  };
  unsigned total = 0;
  for (auto &w : weights) total += w.second;
  unsigned r = rng_.below(total);
  for (auto &w : weights) {
    if (r < w.second) return segment(o, s, w.first);
    r -= w.second;
  }
  return 0;
}

void Generator::functions() {
  Scope plain;
  plain.shared = true;
  for (int i = 0; i < 8; i++) {
    std::string name = "leaf" + std::to_string(i);
    label(funcs_, name);
    long n = alu_run(funcs_, plain, rng_.range(1, 8), false);
    if (rng_.chance(30)) n += forward(funcs_, plain);
    line(funcs_, "ret");
    leaves_.push_back(name);
    leaf_cost_.push_back(n + 1);
  }
  for (int i = 0; i < 4; i++) {
    std::string name = "alt" + std::to_string(i);
    label(funcs_, name);
    alu_run(funcs_, plain, rng_.range(1, 5), false);
    line(funcs_, "jr x5");
    alt_leaves_.push_back(name);
  }
  for (int i = 0; i < 4; i++) {
    std::string name = "mid" + std::to_string(i);
    label(funcs_, name);
    line(funcs_, "mv x4, x1");
    alu_run(funcs_, plain, rng_.range(0, 3), false);
    line(funcs_, "jal x1, " + rng_.pick(leaves_));
    alu_run(funcs_, plain, rng_.range(0, 3), false);
    line(funcs_, "jr x4");
    mids_.push_back(name);
  }
}

std::string Generator::trap_handler() {
  std::ostringstream o;
  o << "  .balign 64\ntrap_handler:\n"
       "  csrrw x31, mscratch, x31\n"
       "  sd x28, 0(x31)\n"
       "  sd x29, 8(x31)\n"
       "  sd x30, 16(x31)\n"
       "  csrr x28, mcause\n"
       "  li x29, 2\n"
       "  beq x28, x29, .Ltrap_illegal\n"
       "  li x29, 8\n"
       "  beq x28, x29, .Ltrap_ecall\n"
       "  li x29, 9\n"
       "  beq x28, x29, .Ltrap_ecall\n"
       "  addi x28, x28, 0x100\n"
       "  slli x28, x28, 1\n"
       "  ori x28, x28, 1\n"
       "  la x29, tohost\n"
       "  sd x28, 0(x29)\n"
       ".Ltrap_hang:\n"
       "  j .Ltrap_hang\n"
       // skip the instruction, its length from the low bits of mtval
       ".Ltrap_illegal:\n"
       "  csrr x28, mtval\n"
       "  andi x28, x28, 3\n"
       "  li x29, 3\n"
       "  li x30, 2\n"
       "  bne x28, x29, .Ltrap_skip\n"
       "  li x30, 4\n"
       ".Ltrap_skip:\n"
       "  csrr x28, mepc\n"
       "  add x28, x28, x30\n"
       "  csrw mepc, x28\n"
       "  j .Ltrap_return\n"
       // ecall from s or u mode resumes in m mode
       ".Ltrap_ecall:\n"
       "  la x28, resume_addr\n"
       "  ld x28, 0(x28)\n"
       "  csrw mepc, x28\n"
       "  li x29, 0x1800\n"
       "  csrs mstatus, x29\n"
       ".Ltrap_return:\n"
       "  ld x28, 0(x31)\n"
       "  ld x29, 8(x31)\n"
       "  ld x30, 16(x31)\n"
       "  csrrw x31, mscratch, x31\n"
       "  mret\n";
  return o.str();
}

std::string Generator::prologue() {
  std::ostringstream o;
  o << "  .option norelax\n"
       "  .section .text.init, \"ax\", @progbits\n"
       "  .globl _start\n"
       "_start:\n"
       "  la x28, trap_handler\n"
       "  csrw mtvec, x28\n"
       "  la x28, trap_save\n"
       "  csrw mscratch, x28\n"
       "  csrw medeleg, x0\n"
       "  csrw mideleg, x0\n"
       "  csrw mie, x0\n"
       // pmp entry 0 grants everything so s and u fetches pass
       "  li x28, -1\n"
       "  srli x28, x28, 10\n"
       "  csrw pmpaddr0, x28\n"
       "  li x28, 0x1f\n"
       "  csrw pmpcfg0, x28\n"
       "  li x28, 0x2000\n"
       "  csrs mstatus, x28\n"
       "  csrw fcsr, x0\n"
       "  la x3, scratch + 2048\n"
       "  la x2, stack_top\n"
       "  addi x2, x2, -512\n"
       // pointer entries of the page tables
       "  la x28, pt_mid\n"
       "  srli x28, x28, 12\n"
       "  slli x28, x28, 10\n"
       "  ori x28, x28, 1\n"
       "  la x29, pt_root\n"
       "  sd x28, 0(x29)\n"
       "  la x28, pt_super\n"
       "  srli x28, x28, 12\n"
       "  slli x28, x28, 10\n"
       "  ori x28, x28, 1\n"
       "  la x29, pt_mid\n"
       "  sd x28, 16(x29)\n"
       "  la x28, pt_user\n"
       "  srli x28, x28, 12\n"
       "  slli x28, x28, 10\n"
       "  ori x28, x28, 1\n"
       "  sd x28, 24(x29)\n"
       // satp with another asid, for satp writes in s mode
       "  la x28, pt_root\n"
       "  srli x28, x28, 12\n"
       "  li x29, "
    << hex((uint64_t(8) << 60) | (uint64_t(rng_.below(1u << 16)) << 44))
    << "\n"
       "  or x28, x28, x29\n"
       "  sd x28, 2040(x3)\n";
  for (unsigned r = 8; r < 28; r++) o << "  li x" << r << ", " << hex(rng_.next()) << "\n";
  for (unsigned f = 0; f < 8; f++) o << "  fmv.d.x f" << f << ", x" << 8 + f << "\n";
  o << "  j main\n" << trap_handler();
  return o.str();
}

std::string Generator::data() {
  std::ostringstream o;
  o << "  .section .tohost, \"aw\", @progbits\n"
       "  .balign 64\n"
       "  .globl tohost\n"
       "tohost:\n"
       "  .dword 0\n"
       "  .balign 64\n"
       "  .globl fromhost\n"
       "fromhost:\n"
       "  .dword 0\n"
       "  .data\n"
       "  .balign 4096\n"
       "pt_root:\n"
       "  .dword 0\n"
    << "  .dword " << hex((0x80000ull << 10) | kUserLeaf) << "\n"
    << "  .dword " << hex((0x80000ull << 10) | kSuperLeaf) << "\n"
    << "  .skip " << 509 * 8 << "\n"
    << "pt_mid:\n"
       "  .dword 0\n"
    << "  .dword " << hex((0x80000ull << 10) | kSuperLeaf) << "\n"
    << "  .dword 0\n  .dword 0\n"
    << "  .dword " << hex((0x80000ull << 10) | kUserLeaf) << "\n"
    << "  .skip " << 507 * 8 << "\n";
  o << "pt_super:\n";
  for (uint64_t i = 0; i < 512; i++) o << "  .dword " << hex(((0x80000ull + i) << 10) | kSuperLeaf) << "\n";
  o << "pt_user:\n";
  for (uint64_t i = 0; i < 512; i++) o << "  .dword " << hex(((0x80000ull + i) << 10) | kUserLeaf) << "\n";
  o << "scratch:\n";
  for (int i = 0; i < 64; i++) o << "  .dword " << hex(rng_.next()) << "\n";
  o << "  .skip " << 4096 - 64 * 8 << "\n"
       "trap_save:\n"
       "  .skip 64\n"
       "resume_addr:\n"
       "  .dword 0\n"
       "  .balign 16\n"
       "stack:\n"
       "  .skip 16384\n"
       "stack_top:\n";
  return o.str();
}

std::string Generator::build() {
  functions();
  std::ostringstream main;
  main << "  .text\nmain:\n";

  // every feature once, in random order, then a random mix
  std::vector<Feature> first = {Feature::kLoop,       Feature::kCall,      Feature::kIndirectCall,
                                Feature::kJumpTable,  Feature::kRecursion, Feature::kSelfModify,
                                Feature::kStraddle,   Feature::kIllegal,   Feature::kContext,
                                Feature::kSupervisor, Feature::kUser,      Feature::kForward};
  for (size_t i = first.size(); i > 1; i--) std::swap(first[i - 1], first[rng_.below(unsigned(i))]);
  Scope top;
  for (Feature f : first) budget_ -= segment(main, top, f);

  static const std::vector<std::pair<Feature, unsigned>> weights = {
      {Feature::kAlu, 22},       {Feature::kForward, 12},    {Feature::kLoop, 12},     {Feature::kCall, 8},
      {Feature::kIndirectCall, 4}, {Feature::kJumpTable, 5},   {Feature::kRecursion, 2}, {Feature::kSelfModify, 2},
      {Feature::kStraddle, 8},     {Feature::kIllegal, 3},     {Feature::kContext, 3},   {Feature::kSupervisor, 3},
      {Feature::kUser, 3},
  };
  unsigned total = 0;
  for (auto &w : weights) total += w.second;
  while (budget_ > 0 && code_bytes_ < kCodeLimit) {
    unsigned r = rng_.below(total);
    for (auto &w : weights) {
      if (r < w.second) {
        budget_ -= segment(main, top, w.first);
        break;
      }
      r -= w.second;
    }
  }

  main << "pass:\n"
          "  li x28, 1\n"
          "  la x29, tohost\n"
          "  sd x28, 0(x29)\n"
          ".Lpass_hang:\n"
          "  j .Lpass_hang\n";
  return prologue() + main.str() + funcs_.str() + data();
}

const char *kLinkerScript =
    "OUTPUT_ARCH(riscv)\n"
    "ENTRY(_start)\n"
    "SECTIONS\n"
    "{\n"
    "  . = 0x80000000;\n"
    "  .text.init : { *(.text.init) }\n"
    "  .text : { *(.text .text.*) }\n"
    "  . = ALIGN(0x1000);\n"
    "  .tohost : { *(.tohost) }\n"
    "  .data : { *(.data .data.*) *(.sdata .sdata.*) *(.bss .bss.*) *(COMMON) }\n"
    "  ASSERT(. <= 0x80200000, \"program exceeds 2 MiB\")\n"
    "}\n";

bool write_file(const std::string &path, const std::string &text, std::string &err) {
  std::ofstream f(path);
  if (!f) {
    err = "cannot write " + path;
    return false;
  }
  f << text;
  f.close();
  if (!f) {
    err = "cannot write " + path;
    return false;
  }
  return true;
}

}  // namespace

std::string progen_assembly(unsigned n_instr, unsigned seed) {
  Generator g(n_instr, seed);
  return g.build();
}

bool progen_build_elf(unsigned n_instr, unsigned seed, const std::string &dir, std::string &elf_path,
                      std::string &err) {
  mkdir(dir.c_str(), 0755);
  std::string stem = dir + "/random_" + std::to_string(seed) + "_" + std::to_string(n_instr);
  std::string source = stem + ".S";
  std::string script = stem + ".ld";
  std::string log = stem + ".log";
  if (!write_file(source, progen_assembly(n_instr, seed), err)) return false;
  if (!write_file(script, kLinkerScript, err)) return false;

  const char *env = getenv("RISCV_GCC");
  std::string gcc = env && *env ? env : "riscv64-unknown-elf-gcc";
  elf_path = stem + ".elf";
  std::string cmd = gcc + " -march=rv64gc -mabi=lp64d -nostdlib -static -T " + script + " -o " + elf_path + " " +
                    source + " > " + log + " 2>&1";
  int rc = system(cmd.c_str());
  if (rc != 0) {
    std::ifstream f(log);
    std::stringstream text;
    text << f.rdbuf();
    err = "progen: build failed (" + cmd + "): " + text.str();
    return false;
  }
  return true;
}
