#include "case.inc"

# straight-line code from reset, so every block falls through to the next
# without a taken branch or a redirect between them
  .section .text.init
  .globl _start
_start:
  .rept 40
  addi s1, s1, 1
  .endr
  li t0, 40
  bne s1, t0, 1f
  pass
1:
  fail 2

  tohost_section
