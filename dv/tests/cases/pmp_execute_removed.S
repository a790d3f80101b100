#include "case.inc"

# M mode locks a read-only PMP entry over the page that holds its next
# instruction, so that instruction must fetch with an access fault
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  la t0, locked_page
  srli t0, t0, 2
  ori t0, t0, 0x1ff
  csrw pmpaddr0, t0
  j lock

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 1
  bne t0, t1, bad
  csrr t0, mtval
  la t1, locked_page
  bne t0, t1, bad
  pass
bad:
  fail 2

  .balign 4096
  .skip 4096 - 8
lock:
  li t0, 0x99
  csrw pmpcfg0, t0
locked_page:
  addi a0, a0, 1
  j bad

  tohost_section
