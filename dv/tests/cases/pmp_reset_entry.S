#include "case.inc"

# S mode runs without any PMP write, through the entry 0 that Spike opens at
# reset (NAPOT over all memory with read, write and execute)
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  li s0, 20
  li s1, 0
  enter_s s_main

s_main:
  addi s1, s1, 1
  addi s0, s0, -1
  bnez s0, s_main
  ecall

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 9
  bne t0, t1, 1f
  li t0, 20
  bne s1, t0, 1f
  pass
1:
  fail 2

  tohost_section
