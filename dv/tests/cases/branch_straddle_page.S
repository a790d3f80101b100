#include "case.inc"

# a taken 32-bit conditional branch that straddles a 4 KiB page boundary,
# which is never predicted taken, and a loop around it
  .section .text.init
  .globl _start
_start:
  li s0, 60
  li s1, 0
  j loop
  .balign 4096
  .skip 4096 - 16
loop:
  addi s1, s1, 1
  addi t1, t1, 1
  addi t2, t2, 1
  rvc c.addi s0, -1
  bnez s0, loop
  li t0, 60
  bne s1, t0, bad
  pass
bad:
  fail 2

  tohost_section
