#include "case.inc"

# blocks cut by an ecall, a FENCE.I and a CSR write that sit behind a
# conditional branch of the same block, so training sees entries whose
# recorded slots lie on both sides of the cut
  .section .text.init
  .globl _start
_start:
  la t0, trap
  csrw mtvec, t0
  li s0, 40
  li s1, 0
  li s2, 0
  li s3, 0x3b
  j loop

  .balign 64
loop:
  andi t0, s3, 1
  beqz t0, 1f
  addi s1, s1, 1
1:
  ecall
  andi t0, s3, 2
  bnez t0, 2f
  addi s2, s2, 1
2:
  fence.i
  beqz t0, 3f
  addi s2, s2, 2
3:
  csrw mscratch, s0
  srli s3, s3, 1
  bnez s3, 4f
  li s3, 0x3b
4:
  addi s0, s0, -1
  bnez s0, loop
  li t0, 40
  csrr t1, mscratch
  li t2, 1
  bne t1, t2, bad
  pass
bad:
  fail 2

  .balign 64
trap:
  csrr t6, mepc
  addi t6, t6, 4
  csrw mepc, t6
  mret

  tohost_section
