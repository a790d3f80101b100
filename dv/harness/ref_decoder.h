#pragma once

#include <cstdint>
#include <string>

enum RefFu : unsigned {
  FU_ALU = 0,
  FU_BRANCH = 1,
  FU_JUMP = 2,
  FU_MUL = 3,
  FU_DIV = 4,
  FU_LOAD = 5,
  FU_STORE = 6,
  FU_AMO = 7,
  FU_FPU = 8,
  FU_FMA = 9,
  FU_FDIV = 10,
  FU_CSR = 11,
  FU_FENCE = 12,
  FU_SYSTEM = 13,
  FU_FAULT = 15
};

enum RefBr : unsigned {
  BR_NONE = 0,
  BR_COND = 1,
  BR_JUMP = 2,
  BR_CALL = 3,
  BR_IND = 4,
  BR_ICALL = 5,
  BR_RET = 6
};

enum RefCause : unsigned {
  CAUSE_FETCH_ACCESS = 1,
  CAUSE_ILLEGAL = 2,
  CAUSE_FETCH_PAGE = 12
};

struct RefUop {
  uint64_t pc;
  uint32_t instr, einstr, instr2;
  bool rvc, fused;
  unsigned fu, br, rd;
  bool rd_v, rd_fp;
  unsigned rs1;
  bool rs1_v, rs1_fp;
  unsigned rs2;
  bool rs2_v, rs2_fp;
  unsigned rs3;
  bool rs3_v;
  uint64_t imm;
  bool fault;
  unsigned cause;
  uint64_t tval;
};

// one instruction, a 16-bit one in the low half; false when illegal, and out
// then holds the fault micro-op
bool ref_decode(uint64_t pc, uint32_t bits, RefUop &out);

// true when the pair fuses, with the fused micro-op in out; the caller checks
// that both sit in one fetch block
bool ref_fuse(const RefUop &first, const RefUop &second, RefUop &out);

unsigned ref_length(uint32_t bits);

// 32-bit form of a 16-bit instruction, 0 when it is reserved
uint32_t ref_expand(uint16_t bits);

// fault micro-op of a fetch fault (cause 1 or 12)
RefUop ref_fetch_fault(uint64_t pc, unsigned cause, uint64_t tval);

bool ref_is_link(unsigned reg);

// empty string when equal, else the differing fields
std::string ref_diff(const RefUop &expected, const RefUop &seen);
std::string ref_format(const RefUop &uop);
