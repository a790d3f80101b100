#include "case.inc"

# a warm loop ends a block with a 32-bit instruction that crosses from line L
# into line L + 1; calls to twelve lines in the I-cache set of L + 1 evict it
# between passes, which must remove the window that recorded both lines
  .section .text.init
  .globl _start
_start:
  li s1, 0
  li s2, 0
  li s3, 6
pass_loop:
  li s0, 8
  jal ra, kernel
  la s4, evict
  addi s4, s4, 64
  li s5, 12
1:
  jalr ra, 0(s4)
  li t0, 4096
  add s4, s4, t0
  addi s5, s5, -1
  bnez s5, 1b
  addi s3, s3, -1
  bnez s3, pass_loop

  li t0, 6 * 8 * 16
  bne s1, t0, 2f
  li t0, 6 * 12
  bne s2, t0, 2f
  pass
2:
  fail 2

  .balign 4096
  .skip 64 - 32
kernel:
  .rept 7
  addi s1, s1, 1
  .endr
  rvc c.addi s1, 1
  addi s1, s1, 1
  .rept 6
  addi s1, s1, 1
  .endr
  rvc c.addi s1, 1
  addi s0, s0, -1
  bnez s0, kernel
  ret

  # twelve stubs at the address of line L + 1 plus multiples of 4 KiB
  .balign 4096
evict:
  .rept 12
  .skip 64
  addi s2, s2, 1
  ret
  .balign 4096
  .endr

  tohost_section
