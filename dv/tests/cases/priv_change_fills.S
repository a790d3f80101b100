#include "case.inc"

# Eight rounds of mret from M to U and ecall from U back to M, each on lines
# not fetched before. The straight code after each mret and ecall is predicted
# and prefetched on the wrong path until the redirect, so fill buffers taken
# in one mode are still waiting for the bus when priv_i changes. Each mode's
# code starts a page of its own, so that no block predicted in one mode runs
# into the lines of the other before the jump at the end is corrected.
#define ROUNDS 8

  .section .text.init
  .globl _start
_start:
  pmp_open
  li s0, 0
  li s1, 0
  li s2, 0
  li s3, 0

  .irp round, 0, 1, 2, 3, 4, 5, 6, 7
  la t0, handler_\round
  csrw mtvec, t0
  la t0, user_\round
  csrw mepc, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  mret
  .rept 128
  addi s2, s2, 1
  .endr
  j m_park

  .balign 4096
user_\round:
  .rept 16
  addi s1, s1, 1
  .endr
  ecall
  .rept 128
  addi s3, s3, 1
  .endr
  j u_park

  .balign 4096
handler_\round:
  csrr t0, mcause
  li t1, 8
  bne t0, t1, bad
  addi s0, s0, 1
  .endr

  li t0, ROUNDS
  bne s0, t0, bad
  li t0, ROUNDS * 16
  bne s1, t0, bad
  bnez s2, bad
  bnez s3, bad
  pass
bad:
  fail 2

  .balign 64
m_park:
  j m_park

  .balign 64
u_park:
  j u_park

  tohost_section
