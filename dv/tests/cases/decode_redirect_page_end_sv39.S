#include "case.inc"

# The targets of decode_redirect_page_end in S mode on 4 KiB pages, so the
# page-straddling instruction needs the ITLB entries of two pages. Every page
# stays in the ITLB after the first pass.
  .equ ITERATIONS, 2000
  .equ MAPPED_PAGES, 8

  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  sv39_tables

  # level0[i] maps FAR4K_VA + i pages onto the .far4k pages
  la t0, level0
  li t1, ((0x80300000 >> 12) << 10) | PTE_LEAF
  li t2, MAPPED_PAGES
  li t3, 1 << 10
1:
  sd t1, 0(t0)
  addi t0, t0, 8
  add t1, t1, t3
  addi t2, t2, -1
  bnez t2, 1b

  satp_on 3
  enter_s_va FAR4K_VA

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 9
  bne t0, t1, bad
  pass
bad:
  fail 2

  .option norelax
  .section .far4k, "ax"
page0:
  li s0, ITERATIONS
  li s1, 0xace1
  li s3, 0xb400
  la s2, targets

  # galois step of a 16-bit lfsr, then two bits select the target
s_loop:
  andi t1, s1, 1
  sub t1, x0, t1
  and t1, t1, s3
  srli s1, s1, 1
  xor s1, s1, t1
  andi t0, s1, 3
  slli t0, t0, 3
  add t0, t0, s2
  ld t0, 0(t0)
  jalr ra, 0(t0)
  addi s0, s0, -1
  bnez s0, s_loop
  ecall

  .balign 8
targets:
  .dword FAR4K_VA + (f_straddle - page0), FAR4K_VA + (f_page_end - page0)
  .dword FAR4K_VA + (f_middle - page0), FAR4K_VA + (f_fused - page0)

  .org 0x1ffe
f_straddle:
  addi a1, a1, 1
  addi a1, a1, 2
  ret

  .org 0x3ffe
f_page_end:
  rvc c.lui a2, 1
  addi a2, a2, 2
  ret

  .org 0x5100
f_middle:
  addi a3, a3, 1
  addi a3, a3, 2
  ret

  .org 0x511c
f_fused:
  lui a4, 1
  addi a4, a4, 1
  addi a4, a4, 2
  ret

  page_tables
  tohost_section
