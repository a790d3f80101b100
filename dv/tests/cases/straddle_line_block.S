#include "case.inc"

# 32-bit instructions that cross a block (32 bytes), a line (64 bytes) and a
# page boundary, reached both by fall-through and as branch targets
  .section .text.init
  .globl _start
_start:
  li s0, 30
  li s1, 0
loop:
  jal ra, block_cross
  jal ra, line_cross
  jal ra, page_cross
  jal ra, target_straddle
  addi s0, s0, -1
  bnez s0, loop
  li t0, 30 * 8
  bne s1, t0, bad
  pass
bad:
  fail 2

  .balign 64
block_cross:
  addi s1, s1, 1
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  addi t4, t4, 1
  addi t5, t5, 1
  addi t6, t6, 1
  rvc c.nop
  addi s1, s1, 1
  ret

  .balign 64
line_cross:
  .rept 15
  addi t1, t1, 1
  .endr
  rvc c.nop
  addi s1, s1, 1
  addi s1, s1, 1
  ret

  .balign 4096
  .skip 4096 - 16
page_cross:
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  rvc c.nop
  addi s1, s1, 1
  rvc c.addi s1, 1
  ret

  .balign 64
  .skip 30
target_straddle:
  addi s1, s1, 1
  addi s1, s1, 1
  ret

  tohost_section
