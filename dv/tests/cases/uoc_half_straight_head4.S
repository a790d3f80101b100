#include "case.inc"

# a straight loop of 1,152 32-bit instructions, half the micro-op cache
# capacity, whose head sits at byte 4 of its 32-byte window, so every fetch
# block covers the last 28 bytes of one window and the first 4 of the next
  .equ ITERATIONS, 40
  .section .text.init
  .globl _start
_start:
  li s0, ITERATIONS
  j top

  .balign 64
  .skip 4
top:
  .rept 383
  addi t0, t0, 1
  addi t1, t1, 2
  addi t2, t2, 3
  .endr
  addi s0, s0, -1
  beqz s0, 1f
  # bnez reaches 4 KiB, the loop is 4,608 bytes long
  j top
1:
  pass

  tohost_section
