# 200 basic blocks of 4 instructions, each ending in a taken jump
  .equ ITERATIONS, 100
  .include "kernel.inc"
  kernel_start
  .rept 199
  .balign 16
  addi t0, t0, 1
  addi t1, t1, 2
  addi t2, t2, 3
  j 1f
1:
  .endr
  .balign 16
  addi t0, t0, 1
  addi t1, t1, 2
  addi s0, s0, -1
  bnez s0, top
  kernel_end
