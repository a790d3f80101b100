#include "case.inc"

# a 32-bit call and a 32-bit return that straddle a 4 KiB page, reached from
# blocks cut short by the page end, inside a loop with a data-dependent branch
  .section .text.init
  .globl _start
_start:
  la sp, stack_top
  li s0, 48
  li s1, 0
  li s2, 0
  li s3, 0x5a5
  j loop

  .balign 4096
  .skip 4096 - 12
loop:
  addi s1, s1, 1
  andi t0, s3, 1
  rvc c.nop
  call leaf
  srli s3, s3, 1
  bnez s3, 1f
  li s3, 0x5a5
1:
  addi s0, s0, -1
  bnez s0, loop
  li t0, 48
  bne s1, t0, bad
  li t0, 48 * 2
  bne s2, t0, bad
  pass
bad:
  fail 2

  .balign 4096
  .skip 4096 - 18
leaf:
  addi sp, sp, -16
  sd ra, 8(sp)
  beqz t0, 2f
  addi s2, s2, 1
2:
  call inner
  ld ra, 8(sp)
  addi sp, sp, 16
  bnez t0, 3f
  addi s2, s2, 1
3:
  rvc c.nop
  ret

  .balign 4096
  .skip 4096 - 12
inner:
  addi s2, s2, 1
  addi t1, t1, 1
  rvc c.nop
  jalr x0, 0(ra)

  .bss
  .balign 16
stack:
  .skip 4096
stack_top:

  tohost_section
