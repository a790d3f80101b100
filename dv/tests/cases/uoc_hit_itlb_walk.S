#include "case.inc"

# S-mode code on 4 KiB pages: each iteration jumps through 40 pages, more than
# the ITLB holds, and then to one of two targets on two further pages chosen
# by an LFSR bit, so mispredicted jumps land on blocks that hit in the micro-op
# cache while their page walks again
  .equ ITERATIONS, 30
  .equ CHURN_PAGES, 40
  .equ MAPPED_PAGES, CHURN_PAGES + 2
  .equ TARGET_A, 0x100
  .equ NEXT, 0x140
  .equ TARGET_B, (CHURN_PAGES + 1) * 0x1000 + 0x200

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

  satp_on 5
  enter_s_va FAR4K_VA

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 9
  bne t0, t1, bad
  li t0, ITERATIONS * 3
  bne s1, t0, bad
  pass
bad:
  fail 2

  .section .far4k, "ax"
page0:
  li s0, ITERATIONS
  li s1, 0
  li s2, 0xace1
s_loop:
  # next LFSR bit picks the target at the end of the chain
  srli t1, s2, 2
  xor t1, t1, s2
  srli t2, s2, 3
  xor t1, t1, t2
  srli t2, s2, 5
  xor t1, t1, t2
  andi t1, t1, 1
  srli s2, s2, 1
  slli t2, t1, 15
  or s2, s2, t2
  li s3, FAR4K_VA + TARGET_A
  beqz t1, 2f
  li s3, FAR4K_VA + TARGET_B
2:
  li t0, FAR4K_VA + 0x1000 + 0x400 + 0x80
  jr t0

  .org TARGET_A
target_a:
  addi s1, s1, 1
  j s_next

  .org NEXT
s_next:
  addi s1, s1, 2
  addi s0, s0, -1
  bnez s0, s_loop
  ecall

  # churn page i holds one jump to page i + 1, the last one jumps to the target
  .set page, 1
  .rept CHURN_PAGES
  .balign 4096
  .skip 0x400 + (page % 8) * 0x80
  .if page < CHURN_PAGES
  li t0, FAR4K_VA + (page + 1) * 0x1000 + 0x400 + ((page + 1) % 8) * 0x80
  jr t0
  .else
  jr s3
  .endif
  .set page, page + 1
  .endr

  .balign 4096
  .skip TARGET_B & 0xfff
target_b:
  addi s1, s1, 1
  li t0, FAR4K_VA + NEXT
  jr t0

  page_tables
  tohost_section
