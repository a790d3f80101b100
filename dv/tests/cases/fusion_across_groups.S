#include "case.inc"

# lui and auipc pairs placed across decode groups, across blocks and around
# straddling instructions; every pair is entered at an aligned block start
  .section .text.init
  .globl _start
_start:
  li s0, 12
loop:
  jal ra, group_cross
  li t0, 0x12345678
  bne a0, t0, bad

  jal ra, block_cross
  li t0, 0x7fffe800
  bne a1, t0, bad

  jal ra, addi_straddle
  li t0, -0x7ff
  bne a2, t0, bad

  jal ra, lui_straddle
  li t0, 0x2bcde001
  bne a3, t0, bad

  jal ra, mixed
  li t0, 0x1000
  bne a4, t0, bad
  li t0, 0x2000
  bne a5, t0, bad

  addi s0, s0, -1
  bnez s0, loop
  pass
bad:
  fail 2

# lui is the sixth instruction, its addi opens the next group
  .balign 64
group_cross:
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  lui a0, 0x12345
  addi a0, a0, 0x678
  ret

# lui ends the block on parcels 14 and 15, addi is in the next block
  .balign 64
block_cross:
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  lui a1, 0x7ffff
  addi a1, a1, -0x800
  ret

# addi starts on parcel 15 and straddles, so the pair belongs to one block
  .balign 64
addi_straddle:
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  lui a2, 0
  addi a2, a2, -0x7ff
  ret

# lui straddles out of its block and its addi is in the next one
  .balign 64
lui_straddle:
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  lui a3, 0x2bcde
  addi a3, a3, 1
  ret

# rd mismatch, x0, auipc and a pair that ends the second group
  .balign 64
mixed:
  lui a4, 1
  addi a5, a4, 0
  lui zero, 5
  addi zero, zero, 1
  auipc t1, 0
  addi t1, t1, 4
  lui a5, 2
  rvc c.nop
  rvc c.nop
  rvc c.nop
  rvc c.nop
  lui t2, 3
  addi t2, t2, 3
  ret

  tohost_section
