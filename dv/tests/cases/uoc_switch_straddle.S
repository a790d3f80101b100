#include "case.inc"

# a loop whose first block ends with a 32-bit instruction that continues in
# the second block; calls to windows 2 KiB apart push one block's window out of
# the micro-op cache between passes, so the path switches from decode to
# stream and from stream to decode at the straddling instruction
  .section .text.init
  .globl _start
_start:
  li s1, 0
  li s2, 0
  li s3, 6
pass_loop:
  li s0, 4
  jal ra, kernel
  li a0, 0
  jal ra, call_stubs
  li s0, 4
  jal ra, kernel
  li a0, 32
  jal ra, call_stubs
  li s0, 4
  jal ra, kernel
  addi s3, s3, -1
  bnez s3, pass_loop

  li t0, 6 * 3 * 4 * 21
  bne s1, t0, 2f
  li t0, 6 * 24
  bne s2, t0, 2f
  pass
2:
  fail 2

  # twelve stubs at a0 past every 2 KiB step after the kernel
call_stubs:
  mv s6, ra
  la s4, stubs
  add s4, s4, a0
  li s5, 12
1:
  jalr ra, 0(s4)
  li t0, 2048
  add s4, s4, t0
  addi s5, s5, -1
  bnez s5, 1b
  jr s6

  .balign 2048
kernel:
  .rept 15
  rvc c.addi s1, 1
  .endr
  addi s1, s1, 1
  .rept 5
  addi s1, s1, 1
  .endr
  addi s0, s0, -1
  bnez s0, kernel
  ret

  .balign 2048
stubs:
  .rept 12
  addi s2, s2, 1
  ret
  .balign 32
  addi s2, s2, 1
  ret
  .balign 2048
  .endr

  tohost_section
