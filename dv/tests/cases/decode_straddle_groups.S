#include "case.inc"

# a straight RVC-dense loop of 40 windows in which every window ends with a
# 32-bit instruction on parcel 15, so that each block completes the straddler
# of the block before it; a third of the straddlers are ADDIs fused with the
# LUI before them, and a third are LUIs whose ADDI opens the next block
  .equ ITERATIONS, 300

  # 14 parcels, six 16-bit and four 32-bit instructions
  .macro body_plain
  rvc c.addi a1, 1
  addi a2, a2, 3
  rvc c.mv a3, a1
  xor a6, a6, a2
  rvc c.add a4, a2
  addi a7, a7, 1
  rvc c.addi a1, 1
  or t3, t3, a1
  rvc c.mv t4, a3
  rvc c.addi a2, -1
  .endm

  # 14 parcels ending with a LUI whose ADDI straddles
  .macro body_lui_end
  rvc c.addi a1, 1
  addi a2, a2, 3
  rvc c.mv a3, a1
  xor a6, a6, a2
  rvc c.add a4, a2
  addi a7, a7, 1
  rvc c.addi a1, 1
  rvc c.mv t4, a3
  rvc c.addi a2, -1
  lui a0, 0x12345
  .endm

  # 14 parcels opening with the ADDI of a straddling LUI
  .macro body_addi_a5
  addi a5, a5, 1
  rvc c.addi a1, 1
  addi a2, a2, 3
  rvc c.mv a3, a1
  xor a6, a6, a2
  rvc c.add a4, a2
  addi a7, a7, 1
  rvc c.addi a1, 1
  rvc c.mv t4, a3
  rvc c.addi a2, -1
  .endm

  .section .text.init
  .globl _start
_start:
  li s0, ITERATIONS
  li a5, 0
  j top

  .balign 64
top:
  rvc c.nop
  body_plain
  .rept 13
  add a4, a4, a1
  body_lui_end
  addi a0, a0, 0x678
  body_plain
  lui a5, 0x1
  body_addi_a5
  .endr
  add a4, a4, a1
  addi s0, s0, -1
  bnez s0, top

  li t0, 0x12345678
  bne a0, t0, bad
  li t0, 0x1001
  bne a5, t0, bad
  pass
bad:
  fail 2

  tohost_section
