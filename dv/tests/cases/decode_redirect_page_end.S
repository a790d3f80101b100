#include "case.inc"

# An indirect call picks one of four functions from a pseudo-random sequence,
# so most calls mispredict and the function's first block follows a redirect.
# The first instruction of f_straddle is a 32-bit ALU instruction on the last
# parcel of its page. The controls are f_page_end, a 16-bit instruction on the
# last parcel of a page, and two functions in mid-page. The first micro-op of
# f_fused is a LUI and ADDI pair whose ADDI starts in the next window, which no
# window of the micro-op cache holds, so that block is always decoded.
  .equ ITERATIONS, 2000

  .option norelax
  .section .text.init
  .globl _start
_start:
  li s0, ITERATIONS
  li s1, 0xace1
  li s3, 0xb400
  la s2, targets

  # galois step of a 16-bit lfsr, then two bits select the target
loop:
  andi t1, s1, 1
  sub t1, x0, t1
  and t1, t1, s3
  srli s1, s1, 1
  xor s1, s1, t1
  andi t0, s1, 3
  slli t0, t0, 3
  add t0, t0, s2
  ld t0, 0(t0)
  jalr ra, 0(t0)
  addi s0, s0, -1
  bnez s0, loop
  pass

  .org 0x24ffe
f_straddle:
  addi a1, a1, 1
  addi a1, a1, 2
  ret

  .org 0x26ffe
f_page_end:
  rvc c.lui a2, 1
  addi a2, a2, 2
  ret

  .org 0x28100
f_middle:
  addi a3, a3, 1
  addi a3, a3, 2
  ret

  .org 0x2811c
f_fused:
  lui a4, 1
  addi a4, a4, 1
  addi a4, a4, 2
  ret

  .data
  .balign 8
targets:
  .dword f_straddle, f_page_end, f_middle, f_fused

  tohost_section
