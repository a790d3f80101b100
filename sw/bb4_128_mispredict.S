# 128 basic blocks of 4 instructions with one mispredicted return per iteration.
# The called block rewrites ra before it returns, so the return stack always
# predicts the block after the call and the return always mispredicts. The
# return lands past a block that only the wrong path reaches, so it cannot be
# mistaken for a fall-through.
  .equ ITERATIONS, 160
  .include "kernel.inc"
  kernel_start
  .rept 125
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
  addi t2, t2, 3
  call callee
  .balign 16
callee:
  la ra, landing
  addi t2, t2, 3
  ret
  .balign 16
  .rept 4
  nop
  .endr
landing:
  addi t0, t0, 1
  addi t1, t1, 2
  addi s0, s0, -1
  bnez s0, top
  kernel_end
