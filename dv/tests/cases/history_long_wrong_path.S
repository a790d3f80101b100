#include "case.inc"

# a data-dependent branch in front of 64 blocks that each hold two cond
# branches in their BTB entry, so a late mispredict discards up to two history
# bits per block in flight. The first branch of a block is taken in the first
# round only, the second always. Both jump to the next 32-byte block, which
# keeps every block start aligned once they are trained.
  .equ ROUNDS, 160

  .section .text.init
  .globl _start
_start:
  li s0, ROUNDS
  li s1, 0
  li s2, 0x2545f491
  li t5, ROUNDS

  # one 32-byte block per round head, so both of its exits reach the region aligned
  .balign 32
round:
  srli t0, s2, 7
  xor s2, s2, t0
  slli t0, s2, 9
  xor s2, s2, t0
  andi t0, s2, 1
  beqz t0, region
  addi s1, s1, 1
  nop
region:
  .rept 64
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  addi t1, t1, 1
  beq s0, t5, 1f
  addi t2, t2, 1
  beq zero, zero, 1f
  addi t3, t3, 1
1:
  .endr

  addi s0, s0, -1
  bnez s0, round
  pass

  tohost_section
