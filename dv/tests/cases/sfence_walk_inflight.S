#include "case.inc"

# The last instructions of a 4 KiB page remap the next page and run
# SFENCE.VMA. Fetch runs ahead into the next page, so a walk of the old
# mapping is often in flight when the fence is registered. The two physical
# pages hold different code, so using the stale walk changes the commit log.
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  sv39_tables
  pte level0, 1, 0x80301000, PTE_LEAF
  satp_on 5
  la s1, level0 + 8
  li s0, 16
  li s2, 2
  call next_pte
  enter_s_va FAR4K_VA

# s3 = pte of the page that holds the code for s2
next_pte:
  li s3, 0x80301000
  li t0, 1
  beq s2, t0, 1f
  li s3, 0x80302000
1:
  srli s3, s3, 12
  slli s3, s3, 10
  ori s3, s3, PTE_LEAF
  ret

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 9
  bne t0, t1, bad
  bne a0, s2, bad
  addi s0, s0, -1
  beqz s0, done
  li t0, 3
  sub s2, t0, s2
  call next_pte
  enter_s_va FAR4K_VA
done:
  pass
bad:
  fail 2

  .section .far4k, "ax"
  addi t2, t2, 1
  j remap
  .org 0xff0
remap:
  sd s3, 0(s1)
  sfence.vma
  addi t3, t3, 1
  addi t4, t4, 1
  .org 0x1000
  li a0, 1
  ecall
  .org 0x2000
  li a0, 2
  ecall

  page_tables
  tohost_section
