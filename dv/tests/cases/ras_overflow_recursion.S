#include "case.inc"

# recursion 40 deep overflows the 32-entry return stack, so the outer returns
# mispredict; the depth changes between rounds
  .section .text.init
  .globl _start
_start:
  la sp, stack_top
  li s0, 0
  li a0, 40
  call recurse
  li a0, 37
  call recurse
  li a0, 45
  call recurse
  li a0, 40
  call recurse
  li a0, 33
  call recurse
  li t0, 40 + 37 + 45 + 40 + 33 + 5
  bne s0, t0, bad
  pass
bad:
  fail 2

recurse:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi s0, s0, 1
  beqz a0, 1f
  addi a0, a0, -1
  call recurse
1:
  ld ra, 8(sp)
  addi sp, sp, 16
  ret

  .bss
  .balign 16
stack:
  .skip 4096
stack_top:

  tohost_section
