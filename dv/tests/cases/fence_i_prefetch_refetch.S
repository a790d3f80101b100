#include "case.inc"

# every pass rewrites an addi a few lines ahead of a fence.i, then runs into it
# while the prefetch fills issued before the fence are still on AXI
  .section .text.init
  .globl _start
_start:
  li s0, 0
  li s1, 24
  la s2, site
  li s3, 0x00050513
loop:
  slli t0, s0, 20
  add t0, t0, s3
  sw t0, 0(s2)
  li a0, 0
  fence.i
  .rept 24
  addi t6, t6, 1
  .endr
site:
  addi a0, a0, 0
  bne a0, s0, bad
  jal ra, other
  bne a1, s0, bad
  addi s0, s0, 1
  bne s0, s1, loop
  pass
bad:
  fail 2

# the same line is missed again right after a second fence.i, and the
# rewritten addi sits on a halfword boundary
  .balign 64
other:
  la t0, other_site
  slli t1, s0, 20
  li t2, 0x00058593
  add t1, t1, t2
  li a1, 0
  sh t1, 0(t0)
  srli t1, t1, 16
  sh t1, 2(t0)
  fence.i
  rvc c.nop
other_site:
  addi a1, a1, 0
  ret

  tohost_section
