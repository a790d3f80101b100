#include "case.inc"

# A 32-bit addi starts on the last parcel of a mapped page and ends on an
# unmapped one. Fetch must fault with the second page as trap value, four times.
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  sv39_tables
  satp_on 1
  li s0, 4
  enter_s_va FAR4K_VA

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 12
  bne t0, t1, bad
  csrr t0, mtval
  li t1, FAR4K_VA + 0x1000
  bne t0, t1, bad
  csrr t0, mepc
  li t1, FAR4K_VA + 0xffe
  bne t0, t1, bad
  addi s0, s0, -1
  beqz s0, done
  enter_s_va FAR4K_VA
done:
  pass
bad:
  fail 2

  .section .far4k, "ax"
far_page:
  addi a0, a0, 1
  j near_end
  .org 0xff0
near_end:
  addi a1, a1, 1
  addi a1, a1, 2
  addi a1, a1, 3
  rvc c.nop
  addi a1, a1, 4

  page_tables
  tohost_section
