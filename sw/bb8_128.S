# 128 basic blocks of 8 instructions, each ending in a taken jump over a
# 32-byte gap, so that no jump lands on its own fall-through address
  .equ ITERATIONS, 110
  .include "kernel.inc"
  kernel_start
  .rept 127
  .balign 64
  addi t0, t0, 1
  addi t1, t1, 2
  addi t2, t2, 3
  addi t3, t3, 4
  addi t4, t4, 5
  addi t5, t5, 6
  addi t6, t6, 7
  j 1f
  .balign 64
1:
  .endr
  addi t0, t0, 1
  addi t1, t1, 2
  addi t2, t2, 3
  addi t3, t3, 4
  addi t4, t4, 5
  addi t5, t5, 6
  addi s0, s0, -1
  bnez s0, top
  kernel_end
