#include "case.inc"

# S mode under Sv39 runs up to the end of the last page below 2^38. A 32-bit
# addi starts on its last parcel, so the second parcel lies at 2^38, whose
# bits 63 to 38 are not all equal, and gives a page fault with 2^38 as trap
# value. Each pass enters the page at another offset.
#define TOP_VA 0x3ffffff000
#define TOP_PA 0x80300000
#define VA_LIMIT 0x4000000000

  # \table[\index] = \value, for an index whose offset does not fit an immediate
  .macro pte_far table, index, value
  la t0, \table
  li t2, \index * 8
  add t0, t0, t2
  sd \value, 0(t0)
  .endm

  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  sv39_tables
  la t1, level1c
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_V
  pte_far root, 255, t1
  la t1, level0c
  srli t1, t1, 12
  slli t1, t1, 10
  ori t1, t1, PTE_V
  pte_far level1c, 511, t1
  li t1, (TOP_PA >> 12) << 10 | PTE_LEAF
  pte_far level0c, 511, t1
  satp_on 1
  li s0, 0
  enter_s_va TOP_VA + 0xf80

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 12
  bne t0, t1, bad
  csrr t0, mtval
  li t1, VA_LIMIT
  bne t0, t1, bad
  csrr t0, mepc
  li t1, TOP_VA + 0xffe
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
  enter_s_va TOP_VA + 0xffe
pass2:
  enter_s_va TOP_VA + 0xff0
pass3:
  enter_s_va TOP_VA + 0xfe0
bad:
  fail 2

  .section .far4k, "ax"
  .org 0xf80
  .rept 24
  addi a0, a0, 1
  .endr
  .rept 4
  addi a1, a1, 1
  .endr
  addi a1, a1, 2
  addi a1, a1, 3
  addi a1, a1, 4
  rvc c.nop
  addi a1, a1, 5

  page_tables
  .bss
  .balign 4096
level1c:
  .skip 4096
level0c:
  .skip 4096
  tohost_section
