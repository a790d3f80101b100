#include "case.inc"

# a loop that streams from the micro-op cache stores a new immediate into one
# of its own instructions and runs FENCE.I; every later iteration must use it
  .section .text.init
  .globl _start
_start:
  li s0, 40
  li s1, 0
  la s2, site
  li s3, 0x00548493
  li s4, 20
loop:
  .rept 4
  addi s1, s1, 1
  .endr
site:
  addi s1, s1, 1
  addi s0, s0, -1
  bne s0, s4, 1f
  sw s3, 0(s2)
  fence.i
1:
  bnez s0, loop

  li t0, 20 * 5 + 20 * 9
  bne s1, t0, 2f
  pass
2:
  fail 2

  tohost_section
