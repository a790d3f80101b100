#include "case.inc"

# M mode fetches the last page below 2^40. A 32-bit addi starts on its last
# parcel, so the second parcel lies at 2^40 and gives an access fault with
# 2^40, not its 41-bit sign extension, as trap value. Each pass enters the
# page at another offset.
#define TOP_PAGE 0xfffffff000
#define PA_LIMIT 0x10000000000

  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  li s0, 0
  li t0, TOP_PAGE + 0xf80
  jr t0

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 1
  bne t0, t1, bad
  csrr t0, mtval
  li t1, PA_LIMIT
  bne t0, t1, bad
  csrr t0, mepc
  li t1, TOP_PAGE + 0xffe
  bne t0, t1, bad
  addi s0, s0, 1
  li t1, 1
  beq s0, t1, pass1
  li t1, 2
  beq s0, t1, pass2
  li t1, 3
  beq s0, t1, pass3
  li t1, 4
  beq s0, t1, pass1
  pass

pass1:
  li t0, TOP_PAGE + 0xffe
  jr t0
pass2:
  li t0, TOP_PAGE + 0xff0
  jr t0
pass3:
  li t0, TOP_PAGE + 0xfe0
  jr t0
bad:
  fail 2

  .section .top, "ax"
  .org 0xf80
  .rept 24
  addi a0, a0, 1
  .endr
  .org 0xfe0
  .rept 4
  addi a1, a1, 1
  .endr
  addi a1, a1, 2
  addi a1, a1, 3
  addi a1, a1, 4
  rvc c.nop
  # first parcel of addi a1, a1, 5, whose second parcel lies past the page
  .half 0x8593

  tohost_section
