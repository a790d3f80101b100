#include "case.inc"

# An S-mode block jumps to an ecall and is entered in turn through two virtual
# aliases 2 GiB apart, which share its BTB entry but not its jump target, so
# every visit ends in a predecode correction and a BTB write. That write is due
# in the cycle in which the trap handler, placed in the same bank, is looked up
# whenever the ecall commits two cycles after the jump. A fused pair across the
# window boundary keeps the block out of the micro-op cache, so that predecode
# sees every visit.
  .equ ITERATIONS, 600
  .equ BANK, 2
#define ALIAS_TOGGLE 0x180000000

  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  sv39_tables
  pte root, 4, 0x80000000, PTE_LEAF
  satp_on 1
  li s0, ITERATIONS
  la s1, jump_block
  li s2, ALIAS_TOGGLE
  mpp_s
  csrw mepc, s1
  mret

  # m mode, one block in the bank of the jump block
  .balign 128
  .skip BANK * 32
m_trap:
  csrr t0, mcause
  addi t0, t0, -9
  bnez t0, bad
  xor s1, s1, s2
  addi s0, s0, -1
  beqz s0, done
  csrw mepc, s1
  mret

done:
  pass
bad:
  fail 2

  # s mode, reached at both aliases
  .balign 128
  .skip BANK * 32 + 16
jump_block:
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  lui a0, 0x12345
  addi a0, a0, 0x678
  j trap_block

  .balign 32
trap_block:
  ecall

  page_tables
  tohost_section
