#include "case.inc"

# a loop whose body crosses a page with a 32-bit instruction on the boundary,
# so the straddling block always misses while the blocks around it are warm
  .section .text.init
  .globl _start
_start:
  li s0, 40
  li s1, 0
  j loop

  .balign 4096
  .skip 4096 - 24
loop:
  .rept 5
  addi s1, s1, 1
  .endr
  rvc c.addi s1, 1
  addi s1, s1, 1
  .rept 6
  addi s1, s1, 1
  .endr
  addi s0, s0, -1
  bnez s0, loop

  li t0, 40 * 13
  bne s1, t0, 1f
  pass
1:
  fail 2

  tohost_section
