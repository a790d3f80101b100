#include "case.inc"

# S mode runs without translation under one TOR entry that ends at a page.
# A 32-bit addi straddling into the next page, which no entry covers, must
# fault with that page as trap value, and a jump into the page must fault
# with its target.
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  la t0, s_page + 0x1000
  srli t0, t0, 2
  csrw pmpaddr0, t0
  li t0, 0x0f
  csrw pmpcfg0, t0
  li s0, 0
  enter_s s_tail

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 1
  bne t0, t1, bad
  csrr t0, mtval
  bnez s0, second
  la t1, s_page + 0x1000
  bne t0, t1, bad
  csrr t0, mepc
  la t1, s_tail + 14
  bne t0, t1, bad
  li s0, 1
  enter_s s_jump
second:
  la t1, s_page + 0x1040
  bne t0, t1, bad
  csrr t0, mepc
  bne t0, t1, bad
  pass
bad:
  fail 2

  .balign 4
s_jump:
  la t0, s_page + 0x1040
  jr t0

  .balign 4096
s_page:
  .skip 0xff0
s_tail:
  addi a1, a1, 1
  addi a1, a1, 2
  addi a1, a1, 3
  rvc c.nop
  addi a1, a1, 4
  addi a2, a2, 1
  j bad

  tohost_section
