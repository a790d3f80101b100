#include "case.inc"

# the block after an illegal instruction streams from the micro-op cache in
# three iterations of four; when the branch before it falls through, the fault
# micro-op ends the stream and that block must stay out of the queue
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  li s0, 40
  li s1, 0
  li s2, 0
  j loop

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 2
  bne t0, t1, bad
  addi s2, s2, 1
  la t0, hot
  csrw mepc, t0
  mret

  .balign 32
loop:
  addi s0, s0, -1
  andi t2, s0, 3
  addi s1, s1, 1
  .rept 4
  nop
  .endr
  bnez t2, hot
  # illegal instruction at the start of a block, whose successor is hot
  .word 0
  .rept 7
  nop
  .endr
hot:
  .rept 15
  addi s1, s1, 1
  .endr
  bnez s0, loop

  li t0, 10
  bne s2, t0, bad
  li t0, 40 * 16
  bne s1, t0, bad
  pass
bad:
  fail 2

  tohost_section
