#include "case.inc"

# every iteration of a loop calls one of ten stubs in the I-cache set of the
# loop's first line, so that line is evicted while its windows are streaming
  .section .text.init
  .globl _start
_start:
  li s0, 60
  li s1, 0
  li s2, 0
  la s6, stubs
  mv s4, s6
  li s5, 0
  j loop

  .balign 4096
loop:
  .rept 10
  addi s1, s1, 1
  .endr
  jalr ra, 0(s4)
  li t0, 4096
  add s4, s4, t0
  addi s5, s5, 1
  li t0, 10
  bne s5, t0, 1f
  mv s4, s6
  li s5, 0
1:
  addi s0, s0, -1
  bnez s0, loop

  li t0, 60 * 10
  bne s1, t0, 2f
  li t0, 60
  bne s2, t0, 2f
  pass
2:
  fail 2

  .balign 4096
stubs:
  .rept 10
  addi s2, s2, 1
  ret
  .balign 4096
  .endr

  tohost_section
