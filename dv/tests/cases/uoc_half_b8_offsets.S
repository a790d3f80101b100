#include "case.inc"

# 144 blocks of 8 instructions, half the micro-op cache capacity; every block
# after the first is entered at a pseudo-random 4-byte offset within its
# 32-byte window
  .equ ITERATIONS, 40
  .section .text.init
  .globl _start
_start:
  li s0, ITERATIONS
  j top

  .balign 64
top:
  addi t0, t0, 1
  addi t1, t1, 2
  addi t2, t2, 3
  addi t3, t3, 4
  addi t4, t4, 5
  addi t5, t5, 6
  addi t6, t6, 7
  j 1f
  .set seed, 20261
  .rept 142
  .set seed, (seed * 1103515245 + 12345) & 0x7fffffff
  .balign 32
  .skip ((seed >> 16) & 7) * 4
1:
  addi t0, t0, 1
  addi t1, t1, 2
  addi t2, t2, 3
  addi t3, t3, 4
  addi t4, t4, 5
  addi t5, t5, 6
  addi t6, t6, 7
  j 1f
  .endr
  .balign 32
1:
  addi t0, t0, 1
  addi t1, t1, 2
  addi t2, t2, 3
  addi t3, t3, 4
  addi t4, t4, 5
  addi t5, t5, 6
  addi s0, s0, -1
  bnez s0, top
  pass

  tohost_section
