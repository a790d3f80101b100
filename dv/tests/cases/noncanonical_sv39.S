#include "case.inc"

# S-mode jumps under Sv39 to a target that sign-extends from bit 40 but not
# from bit 38, then to one that does not sign-extend from bit 40
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  sv39_tables
  satp_on 1
  li s7, 0
  enter_s s_narrow

  .balign 4
m_trap:
  csrr t0, mcause
  csrr t1, mtval
  addi s7, s7, 1
  li t2, 12
  bne t0, t2, bad
  li t2, 1
  bne s7, t2, second
  li t2, 0x0000004000000000
  bne t1, t2, bad
  enter_s s_wide
second:
  li t2, 0x0000020000000000
  bne t1, t2, bad
  pass
bad:
  fail 2

s_narrow:
  li t0, 0x0000004000000000
  jr t0

s_wide:
  li t0, 0x0000020000000000
  jr t0

  page_tables
  tohost_section
