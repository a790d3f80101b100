#include "case.inc"

# a reserved RVC encoding starts a block and a call to a function that streams
# from the micro-op cache follows it in the same block; the fault micro-op ends
# the stream, so nothing of the function may be delivered before the exception
# redirect
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  li s0, 20
  li s1, 0
  li s2, 0
loop:
  jal ra, leaf
  j block
back:
  addi s0, s0, -1
  bnez s0, loop

  li t0, 20
  bne s2, t0, bad
  li t0, 20 * 6
  bne s1, t0, bad
  pass
bad:
  fail 2

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 2
  bne t0, t1, bad
  addi s2, s2, 1
  la t0, back
  csrw mepc, t0
  mret

  .balign 32
leaf:
  .rept 6
  addi s1, s1, 1
  .endr
  ret

  .balign 32
block:
  # c.ldsp zero, 0(sp)
  .short 0x6002
  jal ra, leaf
  .rept 6
  nop
  .endr

  tohost_section
