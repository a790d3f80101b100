#include "case.inc"

# S mode may fetch only through PMP entry 7, a NAPOT entry over all of memory
# with read, write and execute, while entries 0 to 6 are off
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  li t0, -1
  csrw pmpaddr7, t0
  li t0, 0x1f << 56
  csrw pmpcfg0, t0
  li s0, 20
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
