#include "case.inc"

# loop back-edges whose branch starts on parcel 15 of a 32-byte block, once
# as a 32-bit bnez that takes its second parcel from the next block and once
# as a 16-bit c.bnez that ends the block exactly
  .section .text.init
  .globl _start
_start:
  li s1, 0
  li s0, 100
  j wide
  .balign 32
wide:
  addi s0, s0, -1
  addi s1, s1, 1
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  addi t4, t4, 1
  addi t5, t5, 1
  rvc c.nop
  bnez s0, wide

  li s0, 100
  j narrow
  .balign 32
narrow:
  addi s0, s0, -1
  addi s1, s1, 1
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  addi t4, t4, 1
  addi t5, t5, 1
  rvc c.nop
  rvc c.bnez s0, narrow

  li t0, 200
  bne s1, t0, bad
  pass
bad:
  fail 2

  tohost_section
