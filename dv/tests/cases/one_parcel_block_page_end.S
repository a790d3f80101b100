#include "case.inc"

# blocks cut to one parcel by the page end: a jump to a c.addi on the last
# parcel of a page, and a block whose only parcel is the second half of a
# 32-bit instruction that starts on parcel 15 of the block before it
  .section .text.init
  .globl _start
_start:
  li s0, 40
  li s1, 0
loop:
  la t0, last_parcel
  jalr ra, t0
  la t0, half_block
  jalr ra, t0
  addi s0, s0, -1
  bnez s0, loop
  li t0, 40 * 4
  bne s1, t0, bad
  pass
bad:
  fail 2

  .balign 4096
  .skip 4096 - 2
last_parcel:
  rvc c.addi s1, 1
  rvc c.addi s1, 1
  ret

  .balign 4096
  .skip 4096 - 34
half_block:
  .rept 7
  addi t1, t1, 1
  .endr
  rvc c.nop
  addi s1, s1, 1
  rvc c.nop
  rvc c.addi s1, 1
  ret

  tohost_section
