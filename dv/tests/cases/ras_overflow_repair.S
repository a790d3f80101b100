#include "case.inc"

# recursion past the 32-entry return stack with a data-dependent branch and an
# indirect call at every level, so mispredicts repair from wrapped snapshots
  .section .text.init
  .globl _start
_start:
  la sp, stack_top
  li s0, 0
  li s1, 0
  li s2, 0x1d872b41
  la s3, recurse
  li s4, 6
round:
  li a0, 35
  jalr ra, 0(s3)
  li a0, 33
  call recurse
  li a0, 31
  jalr ra, 0(s3)
  addi s4, s4, -1
  bnez s4, round
  li t0, 6 * (36 + 34 + 32)
  bne s0, t0, bad
  pass
bad:
  fail 2

recurse:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi s0, s0, 1
  srli t0, s2, 3
  xor t0, t0, s2
  slli t1, s2, 5
  xor s2, t0, t1
  andi t0, s2, 1
  beqz t0, 1f
  addi s1, s1, 1
1:
  beqz a0, 3f
  addi a0, a0, -1
  andi t0, s2, 2
  beqz t0, 2f
  jalr ra, 0(s3)
  j 3f
2:
  call recurse
3:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .bss
  .balign 16
stack:
  .skip 8192
stack_top:

  tohost_section
