#include "case.inc"

# A straight loop of 64 fall-through blocks of 32 bytes. Each block holds
# 16-bit instructions up to its last parcel, where a LUI or AUIPC starts and
# ends in the next block, so 63 of the 64 blocks end inside a 32-bit
# instruction. An unfused LUI or AUIPC that ends its block also ends its
# micro-op cache window, so every block of the loop goes through the decoder.
  .equ ITERATIONS, 120
  .equ BLOCKS, 64

  .macro rvc_pair
  rvc c.addi a1, 1
  rvc c.mv a2, a1
  .endm

  .macro rvc_quad
  rvc_pair
  rvc c.add a3, a2
  rvc c.addi a4, -1
  .endm

  # 14 parcels of 16-bit instructions
  .macro rvc_body
  .rept 3
  rvc_quad
  .endr
  rvc_pair
  .endm

  .section .text.init
  .globl _start
_start:
  li s0, ITERATIONS
  j top

  .balign 64
top:
  rvc c.addi a5, 1
  rvc_body
  lui a0, 0x12345
  .set block, 1
  .rept BLOCKS - 2
  rvc_body
  .if block & 1
  auipc a6, 0x1
  .else
  lui a0, 0x12345
  .endif
  .set block, block + 1
  .endr
  .rept 3
  rvc_quad
  .endr
  rvc c.addi s0, -1
  bnez s0, top
  pass

  tohost_section
