#include "case.inc"

# every other iteration the branch into the hot code falls through to a block
# that starts with an illegal instruction and ends with a jump to the hot code.
# The jump's predecode correction makes the hot code, which streams from the
# micro-op cache, the next block, so it is decided as a hit behind the fault
# micro-op and must stay out of the queue until the exception redirect
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  li s0, 160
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
hot:
  .rept 15
  addi s1, s1, 1
  .endr
  bnez s0, loop
  j done

  .balign 32
loop:
  addi s0, s0, -1
  andi t2, s0, 1
  addi s1, s1, 1
  .rept 4
  nop
  .endr
  bnez t2, hot
  # never executed past its first parcel, so the jump is never trained
  .word 0
  .rept 6
  nop
  .endr
  j hot

done:
  li t0, 80
  bne s2, t0, bad
  li t0, 160 * 16
  bne s1, t0, bad
  pass
bad:
  fail 2

  tohost_section
