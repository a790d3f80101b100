#include "ref_decoder.h"

#include <cstdio>
#include <cstring>

namespace {

uint32_t field(uint32_t value, unsigned high, unsigned low) {
  return (value >> low) & ((1u << (high - low + 1)) - 1);
}

uint64_t sext(uint64_t value, unsigned bits) {
  uint64_t sign = 1ull << (bits - 1);
  value &= (bits == 64) ? ~0ull : ((1ull << bits) - 1);
  return (value ^ sign) - sign;
}

uint64_t imm_i(uint32_t i) { return sext(i >> 20, 12); }
uint64_t imm_s(uint32_t i) { return sext((field(i, 31, 25) << 5) | field(i, 11, 7), 12); }

uint64_t imm_b(uint32_t i) {
  uint32_t v = (field(i, 31, 31) << 12) | (field(i, 7, 7) << 11) | (field(i, 30, 25) << 5) |
               (field(i, 11, 8) << 1);
  return sext(v, 13);
}

uint64_t imm_u(uint32_t i) { return sext(i & 0xfffff000u, 32); }

uint64_t imm_j(uint32_t i) {
  uint32_t v = (field(i, 31, 31) << 20) | (field(i, 19, 12) << 12) | (field(i, 20, 20) << 11) |
               (field(i, 30, 21) << 1);
  return sext(v, 21);
}

// 32-bit encoders for the expansion
uint32_t enc_i(uint32_t op, uint32_t f3, unsigned rd, unsigned rs1, int32_t imm) {
  return ((uint32_t(imm) & 0xfff) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
}

uint32_t enc_r(uint32_t op, uint32_t f3, uint32_t f7, unsigned rd, unsigned rs1, unsigned rs2) {
  return (f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
}

uint32_t enc_s(uint32_t op, uint32_t f3, unsigned rs1, unsigned rs2, int32_t imm) {
  uint32_t u = uint32_t(imm) & 0xfff;
  return ((u >> 5) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | ((u & 0x1f) << 7) | op;
}

uint32_t enc_b(uint32_t f3, unsigned rs1, unsigned rs2, int32_t imm) {
  uint32_t u = uint32_t(imm) & 0x1fff;
  return (field(u, 12, 12) << 31) | (field(u, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) |
         (f3 << 12) | (field(u, 4, 1) << 8) | (field(u, 11, 11) << 7) | 0x63;
}

uint32_t enc_j(unsigned rd, int32_t imm) {
  uint32_t u = uint32_t(imm) & 0x1fffff;
  return (field(u, 20, 20) << 31) | (field(u, 10, 1) << 21) | (field(u, 11, 11) << 20) |
         (field(u, 19, 12) << 12) | (rd << 7) | 0x6f;
}

uint32_t enc_u(uint32_t op, unsigned rd, uint32_t imm20) {
  return ((imm20 & 0xfffff) << 12) | (rd << 7) | op;
}

struct Regs {
  char rd = '.', rs1 = '.', rs2 = '.', rs3 = '.';
};

void set_reg(unsigned number, char kind, unsigned &reg, bool &valid, bool *fp) {
  reg = 0;
  valid = false;
  if (fp) *fp = false;
  if (kind == 'x' && number != 0) {
    reg = number;
    valid = true;
  } else if (kind == 'f') {
    reg = number;
    valid = true;
    if (fp) *fp = true;
  }
}

bool fp_fmt_ok(uint32_t fmt) { return fmt == 0 || fmt == 1; }

}  // namespace

unsigned ref_length(uint32_t bits) { return (bits & 3) == 3 ? 4 : 2; }

bool ref_is_link(unsigned reg) { return reg == 1 || reg == 5; }

uint32_t ref_expand(uint16_t c) {
  unsigned quadrant = c & 3;
  unsigned f3 = field(c, 15, 13);
  unsigned rd = field(c, 11, 7);
  unsigned rs2 = field(c, 6, 2);
  unsigned rdp = field(c, 4, 2) + 8;
  unsigned rs1p = field(c, 9, 7) + 8;
  int32_t imm6 = int32_t(sext((field(c, 12, 12) << 5) | field(c, 6, 2), 6));

  if (quadrant == 0) {
    uint32_t uimm_d = (field(c, 12, 10) << 3) | (field(c, 6, 5) << 6);
    uint32_t uimm_w = (field(c, 12, 10) << 3) | (field(c, 6, 6) << 2) | (field(c, 5, 5) << 6);
    switch (f3) {
      case 0: {
        uint32_t nzuimm = (field(c, 12, 11) << 4) | (field(c, 10, 7) << 6) | (field(c, 6, 6) << 2) |
                          (field(c, 5, 5) << 3);
        if (nzuimm == 0) return 0;
        return enc_i(0x13, 0, rdp, 2, int32_t(nzuimm));
      }
      case 1: return enc_i(0x07, 3, rdp, rs1p, int32_t(uimm_d));
      case 2: return enc_i(0x03, 2, rdp, rs1p, int32_t(uimm_w));
      case 3: return enc_i(0x03, 3, rdp, rs1p, int32_t(uimm_d));
      case 5: return enc_s(0x27, 3, rs1p, rdp, int32_t(uimm_d));
      case 6: return enc_s(0x23, 2, rs1p, rdp, int32_t(uimm_w));
      case 7: return enc_s(0x23, 3, rs1p, rdp, int32_t(uimm_d));
      default: return 0;
    }
  }

  if (quadrant == 1) {
    switch (f3) {
      case 0: return enc_i(0x13, 0, rd, rd, imm6);
      case 1:
        if (rd == 0) return 0;
        return enc_i(0x1b, 0, rd, rd, imm6);
      case 2: return enc_i(0x13, 0, rd, 0, imm6);
      case 3:
        if (rd == 2) {
          uint32_t v = (field(c, 12, 12) << 9) | (field(c, 6, 6) << 4) | (field(c, 5, 5) << 6) |
                       (field(c, 4, 3) << 7) | (field(c, 2, 2) << 5);
          if (v == 0) return 0;
          return enc_i(0x13, 0, 2, 2, int32_t(sext(v, 10)));
        } else {
          if (imm6 == 0) return 0;
          return enc_u(0x37, rd, uint32_t(imm6) & 0xfffff);
        }
      case 4: {
        unsigned funct2 = field(c, 11, 10);
        unsigned shamt = (field(c, 12, 12) << 5) | field(c, 6, 2);
        if (funct2 == 0) return enc_i(0x13, 5, rs1p, rs1p, int32_t(shamt));
        if (funct2 == 1) return enc_i(0x13, 5, rs1p, rs1p, int32_t(shamt | 0x400));
        if (funct2 == 2) return enc_i(0x13, 7, rs1p, rs1p, imm6);
        unsigned op2 = field(c, 6, 5);
        if (field(c, 12, 12) == 0) {
          static const uint32_t f3s[4] = {0, 4, 6, 7};
          return enc_r(0x33, f3s[op2], op2 == 0 ? 0x20 : 0, rs1p, rs1p, rdp);
        }
        if (op2 == 0) return enc_r(0x3b, 0, 0x20, rs1p, rs1p, rdp);
        if (op2 == 1) return enc_r(0x3b, 0, 0, rs1p, rs1p, rdp);
        return 0;
      }
      case 5: {
        uint32_t v = (field(c, 12, 12) << 11) | (field(c, 11, 11) << 4) | (field(c, 10, 9) << 8) |
                     (field(c, 8, 8) << 10) | (field(c, 7, 7) << 6) | (field(c, 6, 6) << 7) |
                     (field(c, 5, 3) << 1) | (field(c, 2, 2) << 5);
        return enc_j(0, int32_t(sext(v, 12)));
      }
      default: {
        uint32_t v = (field(c, 12, 12) << 8) | (field(c, 11, 10) << 3) | (field(c, 6, 5) << 6) |
                     (field(c, 4, 3) << 1) | (field(c, 2, 2) << 5);
        return enc_b(f3 == 6 ? 0 : 1, rs1p, 0, int32_t(sext(v, 9)));
      }
    }
  }

  if (quadrant == 2) {
    uint32_t uimm_dsp = (field(c, 12, 12) << 5) | (field(c, 6, 5) << 3) | (field(c, 4, 2) << 6);
    uint32_t uimm_wsp = (field(c, 12, 12) << 5) | (field(c, 6, 4) << 2) | (field(c, 3, 2) << 6);
    uint32_t suimm_d = (field(c, 12, 10) << 3) | (field(c, 9, 7) << 6);
    uint32_t suimm_w = (field(c, 12, 9) << 2) | (field(c, 8, 7) << 6);
    switch (f3) {
      case 0: return enc_i(0x13, 1, rd, rd, int32_t((field(c, 12, 12) << 5) | field(c, 6, 2)));
      case 1: return enc_i(0x07, 3, rd, 2, int32_t(uimm_dsp));
      case 2:
        if (rd == 0) return 0;
        return enc_i(0x03, 2, rd, 2, int32_t(uimm_wsp));
      case 3:
        if (rd == 0) return 0;
        return enc_i(0x03, 3, rd, 2, int32_t(uimm_dsp));
      case 4:
        if (field(c, 12, 12) == 0) {
          if (rs2 == 0) {
            if (rd == 0) return 0;
            return enc_i(0x67, 0, 0, rd, 0);
          }
          return enc_r(0x33, 0, 0, rd, 0, rs2);
        }
        if (rs2 == 0) {
          if (rd == 0) return 0x00100073;
          return enc_i(0x67, 0, 1, rd, 0);
        }
        return enc_r(0x33, 0, 0, rd, rd, rs2);
      case 5: return enc_s(0x27, 3, 2, rs2, int32_t(suimm_d));
      case 6: return enc_s(0x23, 2, 2, rs2, int32_t(suimm_w));
      default: return enc_s(0x23, 3, 2, rs2, int32_t(suimm_d));
    }
  }
  return 0;
}

RefUop ref_fetch_fault(uint64_t pc, unsigned cause, uint64_t tval) {
  RefUop u;
  std::memset(&u, 0, sizeof u);
  u.pc = pc;
  u.fu = FU_FAULT;
  u.fault = true;
  u.cause = cause;
  u.tval = tval;
  return u;
}

bool ref_decode(uint64_t pc, uint32_t bits, RefUop &out) {
  std::memset(&out, 0, sizeof out);
  out.pc = pc;

  bool rvc = (bits & 3) != 3;
  uint32_t raw = rvc ? (bits & 0xffff) : bits;
  uint32_t e = rvc ? ref_expand(uint16_t(raw)) : raw;

  auto illegal = [&]() {
    out = ref_fetch_fault(pc, CAUSE_ILLEGAL, raw);
    out.instr = raw;
    out.rvc = rvc;
    return false;
  };

  if (e == 0) return illegal();
  if (!rvc && field(e, 4, 2) == 7) return illegal();

  unsigned op = field(e, 6, 0);
  unsigned f3 = field(e, 14, 12);
  unsigned f7 = field(e, 31, 25);
  unsigned rd = field(e, 11, 7);
  unsigned rs1 = field(e, 19, 15);
  unsigned rs2 = field(e, 24, 20);
  Regs r;
  uint64_t imm = 0;
  unsigned fu = FU_ALU;
  unsigned br = BR_NONE;

  switch (op) {
    case 0x37:
    case 0x17:
      r.rd = 'x';
      imm = imm_u(e);
      break;
    case 0x6f:
      fu = FU_JUMP;
      r.rd = 'x';
      imm = imm_j(e);
      br = ref_is_link(rd) ? BR_CALL : BR_JUMP;
      break;
    case 0x67:
      if (f3 != 0) return illegal();
      fu = FU_JUMP;
      r.rd = 'x';
      r.rs1 = 'x';
      imm = imm_i(e);
      if (ref_is_link(rd))
        br = BR_ICALL;
      else if (ref_is_link(rs1))
        br = BR_RET;
      else
        br = BR_IND;
      break;
    case 0x63:
      if (f3 == 2 || f3 == 3) return illegal();
      fu = FU_BRANCH;
      r.rs1 = r.rs2 = 'x';
      imm = imm_b(e);
      br = BR_COND;
      break;
    case 0x03:
      if (f3 == 7) return illegal();
      fu = FU_LOAD;
      r.rd = r.rs1 = 'x';
      imm = imm_i(e);
      break;
    case 0x07:
      if (f3 != 2 && f3 != 3) return illegal();
      fu = FU_LOAD;
      r.rd = 'f';
      r.rs1 = 'x';
      imm = imm_i(e);
      break;
    case 0x23:
      if (f3 > 3) return illegal();
      fu = FU_STORE;
      r.rs1 = r.rs2 = 'x';
      imm = imm_s(e);
      break;
    case 0x27:
      if (f3 != 2 && f3 != 3) return illegal();
      fu = FU_STORE;
      r.rs1 = 'x';
      r.rs2 = 'f';
      imm = imm_s(e);
      break;
    case 0x13:
      if (f3 == 1 && field(e, 31, 26) != 0) return illegal();
      if (f3 == 5 && field(e, 31, 26) != 0 && field(e, 31, 26) != 0x10) return illegal();
      r.rd = r.rs1 = 'x';
      imm = imm_i(e);
      break;
    case 0x1b:
      if (f3 != 0 && f3 != 1 && f3 != 5) return illegal();
      if (f3 == 1 && f7 != 0) return illegal();
      if (f3 == 5 && f7 != 0 && f7 != 0x20) return illegal();
      r.rd = r.rs1 = 'x';
      imm = imm_i(e);
      break;
    case 0x33:
      if (f7 == 1)
        fu = f3 < 4 ? FU_MUL : FU_DIV;
      else if (f7 == 0x20) {
        if (f3 != 0 && f3 != 5) return illegal();
      } else if (f7 != 0)
        return illegal();
      r.rd = r.rs1 = r.rs2 = 'x';
      break;
    case 0x3b:
      if (f7 == 1) {
        if (f3 == 0)
          fu = FU_MUL;
        else if (f3 >= 4)
          fu = FU_DIV;
        else
          return illegal();
      } else if (f7 == 0) {
        if (f3 != 0 && f3 != 1 && f3 != 5) return illegal();
      } else if (f7 == 0x20) {
        if (f3 != 0 && f3 != 5) return illegal();
      } else
        return illegal();
      r.rd = r.rs1 = r.rs2 = 'x';
      break;
    case 0x2f: {
      if (f3 != 2 && f3 != 3) return illegal();
      unsigned f5 = field(e, 31, 27);
      fu = FU_AMO;
      r.rd = r.rs1 = 'x';
      if (f5 == 2) {
        if (rs2 != 0) return illegal();
      } else {
        static const bool ok[32] = {1, 1, 0, 1, 1, 0, 0, 0, 1, 0, 0, 0, 1, 0, 0, 0,
                                    1, 0, 0, 0, 1, 0, 0, 0, 1, 0, 0, 0, 1, 0, 0, 0};
        if (!ok[f5]) return illegal();
        r.rs2 = 'x';
      }
      break;
    }
    case 0x0f:
      if (f3 > 1) return illegal();
      fu = FU_FENCE;
      break;
    case 0x73:
      if (f3 == 0) {
        if (e == 0x00000073 || e == 0x00100073 || e == 0x30200073 || e == 0x10200073 ||
            e == 0x10500073) {
          fu = FU_SYSTEM;
        } else if (f7 == 0x09 && rd == 0) {
          fu = FU_FENCE;
          r.rs1 = r.rs2 = 'x';
        } else
          return illegal();
      } else if (f3 == 4)
        return illegal();
      else {
        fu = FU_CSR;
        r.rd = 'x';
        if (f3 < 4) r.rs1 = 'x';
        imm = e >> 20;
      }
      break;
    case 0x43:
    case 0x47:
    case 0x4b:
    case 0x4f:
      if (!fp_fmt_ok(field(e, 26, 25))) return illegal();
      fu = FU_FMA;
      r.rd = r.rs1 = r.rs2 = r.rs3 = 'f';
      break;
    case 0x53: {
      unsigned fmt = f7 & 3;
      if (!fp_fmt_ok(fmt)) return illegal();
      switch (f7 >> 2) {
        case 0x00:
        case 0x01:
        case 0x02:
          fu = FU_FPU;
          r.rd = r.rs1 = r.rs2 = 'f';
          break;
        case 0x03:
          fu = FU_FDIV;
          r.rd = r.rs1 = r.rs2 = 'f';
          break;
        case 0x0b:
          if (rs2 != 0) return illegal();
          fu = FU_FDIV;
          r.rd = r.rs1 = 'f';
          break;
        case 0x04:
          if (f3 > 2) return illegal();
          fu = FU_FPU;
          r.rd = r.rs1 = r.rs2 = 'f';
          break;
        case 0x05:
          if (f3 > 1) return illegal();
          fu = FU_FPU;
          r.rd = r.rs1 = r.rs2 = 'f';
          break;
        case 0x08:
          if (rs2 != (fmt == 0 ? 1u : 0u)) return illegal();
          fu = FU_FPU;
          r.rd = r.rs1 = 'f';
          break;
        case 0x14:
          if (f3 > 2) return illegal();
          fu = FU_FPU;
          r.rd = 'x';
          r.rs1 = r.rs2 = 'f';
          break;
        case 0x18:
          if (rs2 > 3) return illegal();
          fu = FU_FPU;
          r.rd = 'x';
          r.rs1 = 'f';
          break;
        case 0x1a:
          if (rs2 > 3) return illegal();
          fu = FU_FPU;
          r.rd = 'f';
          r.rs1 = 'x';
          break;
        case 0x1c:
          if (rs2 != 0 || f3 > 1) return illegal();
          fu = FU_FPU;
          r.rd = 'x';
          r.rs1 = 'f';
          break;
        case 0x1e:
          if (rs2 != 0 || f3 != 0) return illegal();
          fu = FU_FPU;
          r.rd = 'f';
          r.rs1 = 'x';
          break;
        default:
          return illegal();
      }
      break;
    }
    default:
      return illegal();
  }

  out.instr = raw;
  out.einstr = e;
  out.rvc = rvc;
  out.fu = fu;
  out.br = br;
  out.imm = imm;
  set_reg(rd, r.rd, out.rd, out.rd_v, &out.rd_fp);
  set_reg(rs1, r.rs1, out.rs1, out.rs1_v, &out.rs1_fp);
  set_reg(rs2, r.rs2, out.rs2, out.rs2_v, &out.rs2_fp);
  set_reg(field(e, 31, 27), r.rs3, out.rs3, out.rs3_v, nullptr);
  return true;
}

bool ref_fuse(const RefUop &first, const RefUop &second, RefUop &out) {
  if (first.fault || second.fault || first.rvc || second.rvc || first.fused) return false;
  unsigned op = first.einstr & 0x7f;
  if (op != 0x37 && op != 0x17) return false;
  if ((second.einstr & 0x707f) != 0x0013) return false;
  unsigned rd = field(first.einstr, 11, 7);
  if (rd == 0) return false;
  if (field(second.einstr, 11, 7) != rd || field(second.einstr, 19, 15) != rd) return false;
  if (second.pc != first.pc + 4) return false;
  out = first;
  out.fused = true;
  out.instr2 = second.instr;
  out.rs1 = out.rs2 = out.rs3 = 0;
  out.rs1_v = out.rs2_v = out.rs3_v = false;
  out.rs1_fp = out.rs2_fp = false;
  out.imm = first.imm + imm_i(second.einstr);
  return true;
}

std::string ref_diff(const RefUop &a, const RefUop &b) {
  std::string s;
  char buffer[160];
  auto check = [&](const char *name, uint64_t x, uint64_t y) {
    if (x == y) return;
    std::snprintf(buffer, sizeof buffer, "%s%s exp 0x%llx seen 0x%llx", s.empty() ? "" : ", ", name,
                  (unsigned long long)x, (unsigned long long)y);
    s += buffer;
  };
  check("pc", a.pc, b.pc);
  check("instr", a.instr, b.instr);
  check("einstr", a.einstr, b.einstr);
  check("instr2", a.instr2, b.instr2);
  check("rvc", a.rvc, b.rvc);
  check("fused", a.fused, b.fused);
  check("fu", a.fu, b.fu);
  check("br", a.br, b.br);
  check("rd", a.rd, b.rd);
  check("rd_v", a.rd_v, b.rd_v);
  check("rd_fp", a.rd_fp, b.rd_fp);
  check("rs1", a.rs1, b.rs1);
  check("rs1_v", a.rs1_v, b.rs1_v);
  check("rs1_fp", a.rs1_fp, b.rs1_fp);
  check("rs2", a.rs2, b.rs2);
  check("rs2_v", a.rs2_v, b.rs2_v);
  check("rs2_fp", a.rs2_fp, b.rs2_fp);
  check("rs3", a.rs3, b.rs3);
  check("rs3_v", a.rs3_v, b.rs3_v);
  check("imm", a.imm, b.imm);
  check("fault", a.fault, b.fault);
  check("cause", a.cause, b.cause);
  check("tval", a.tval, b.tval);
  return s;
}

std::string ref_format(const RefUop &u) {
  char buffer[320];
  std::snprintf(buffer, sizeof buffer,
                "pc 0x%llx instr 0x%08x einstr 0x%08x instr2 0x%08x rvc %d fused %d fu %u br %u "
                "rd %u/%d/%d rs1 %u/%d/%d rs2 %u/%d/%d rs3 %u/%d imm 0x%llx fault %d cause %u "
                "tval 0x%llx",
                (unsigned long long)u.pc, u.instr, u.einstr, u.instr2, u.rvc, u.fused, u.fu, u.br,
                u.rd, u.rd_v, u.rd_fp, u.rs1, u.rs1_v, u.rs1_fp, u.rs2, u.rs2_v, u.rs2_fp, u.rs3,
                u.rs3_v, (unsigned long long)u.imm, u.fault, u.cause, (unsigned long long)u.tval);
  return buffer;
}
