#include "case.inc"

# S-mode code runs through a 1 GiB, a 2 MiB and two 4 KiB mappings, so the
# ITLB misses and installs a leaf at every level
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  sv39_tables
  pte level0, 1, 0x80301000, PTE_LEAF
  satp_on 3
  enter_s s_main

s_main:
  li s0, 12
  li s1, 0
s_loop:
  li t0, FAR2M_VA
  jalr ra, t0
  li t0, FAR2M_VA + 0x1000
  jalr ra, t0
  li t0, FAR4K_VA
  jalr ra, t0
  li t0, FAR4K_VA + 0x1000
  jalr ra, t0
  addi s0, s0, -1
  bnez s0, s_loop
  ecall

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 9
  bne t0, t1, bad
  li t0, 12 * 9
  bne s1, t0, bad
  pass
bad:
  fail 2

  .section .far2m, "ax"
  addi s1, s1, 1
  addi s1, s1, 1
  ret
  .balign 4096
  addi s1, s1, 3
  ret

  .section .far4k, "ax"
  addi s1, s1, 2
  ret
  .balign 4096
  rvc c.addi s1, 1
  addi s1, s1, 1
  ret

  page_tables
  tohost_section
