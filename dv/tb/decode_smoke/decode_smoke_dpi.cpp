#include "ref_decoder.h"

#include <cstdint>

namespace {

RefUop previous_uop;
RefUop current_uop;

uint64_t field_of(const RefUop &u, int index) {
  switch (index) {
    case 0: return u.pc;
    case 1: return u.instr;
    case 2: return u.einstr;
    case 3: return u.instr2;
    case 4: return u.rvc;
    case 5: return u.fused;
    case 6: return u.fu;
    case 7: return u.br;
    case 8: return u.rd;
    case 9: return u.rd_v;
    case 10: return u.rd_fp;
    case 11: return u.rs1;
    case 12: return u.rs1_v;
    case 13: return u.rs1_fp;
    case 14: return u.rs2;
    case 15: return u.rs2_v;
    case 16: return u.rs2_fp;
    case 17: return u.rs3;
    case 18: return u.rs3_v;
    case 19: return u.imm;
    case 20: return u.fault;
    case 21: return u.cause;
    default: return u.tval;
  }
}

}  // namespace

// decode one instruction into the current slot and keep the one before it
extern "C" int tb_ref_decode(unsigned long long pc, unsigned int bits) {
  previous_uop = current_uop;
  return ref_decode(pc, bits, current_uop) ? 1 : 0;
}

// fuse the previous and current instruction, leaving the pair in the current slot
extern "C" int tb_ref_fuse() {
  RefUop fused;
  if (!ref_fuse(previous_uop, current_uop, fused)) return 0;
  current_uop = fused;
  return 1;
}

extern "C" unsigned long long tb_ref_field(int index) { return field_of(current_uop, index); }
