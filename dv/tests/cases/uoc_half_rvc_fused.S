#include "case.inc"

# a straight loop of 1,152 micro-ops in RVC-dense 32-byte windows: each of the
# first 88 windows holds a fused LUI and ADDI pair, placed at byte 0, 8, 16 or
# 24 in turn, and twelve 16-bit instructions (13 micro-ops), and the last
# window closes the loop with 8 micro-ops
  .equ ITERATIONS, 40

  .macro rvc_group
  rvc c.addi a1, 1
  rvc c.addi a2, -1
  rvc c.mv a3, a1
  rvc c.add a4, a2
  .endm

  .macro fused_pair
  lui a0, 0x12345
  addi a0, a0, 0x678
  .endm

  .macro rvc_window groups_before
  .rept \groups_before
  rvc_group
  .endr
  fused_pair
  .rept 3 - \groups_before
  rvc_group
  .endr
  .endm

  .section .text.init
  .globl _start
_start:
  li s0, ITERATIONS
  j top

  .balign 64
top:
  .set groups_before, 0
  .rept 88
  rvc_window groups_before
  .set groups_before, (groups_before + 1) & 3
  .endr
  rvc_group
  rvc c.addi a5, 1
  rvc c.addi a6, 1
  rvc c.addi s0, -1
  bnez s0, top
  pass

  tohost_section
