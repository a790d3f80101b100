#include "case.inc"

# an S-mode loop crosses from FAR4K_VA into the next page with a 32-bit
# instruction on the boundary; once the windows are warm, M mode unmaps the
# second page and fences only its address, so the straddler must fault
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  sv39_tables
  pte level0, 1, 0x80301000, PTE_LEAF
  satp_on 1
  li s0, 30
  li s1, 0
  li s5, 0
  enter_s_va FAR4K_VA + 4096 - 24

  .balign 4
m_trap:
  csrr t0, mcause
  bnez s5, faulted
  li t1, 9
  bne t0, t1, bad
  la t0, level0
  sd zero, 8(t0)
  li t0, FAR4K_VA + 4096
  sfence.vma t0, zero
  li s5, 1
  li s0, 30
  li t0, FAR4K_VA + 4096 - 24
  csrw mepc, t0
  mret
faulted:
  li t1, 12
  bne t0, t1, bad
  csrr t0, mtval
  li t1, FAR4K_VA + 4096
  bne t0, t1, bad
  csrr t0, mepc
  li t1, FAR4K_VA + 4096 - 2
  bne t0, t1, bad
  li t0, 30 * 13 + 6
  bne s1, t0, bad
  pass
bad:
  fail 2

  .section .far4k, "ax"
  .skip 4096 - 24
  .rept 5
  addi s1, s1, 1
  .endr
  rvc c.addi s1, 1
  addi s1, s1, 1
  .rept 6
  addi s1, s1, 1
  .endr
  addi s0, s0, -1
  bnez s0, 1f
  ecall
1:
  li t0, FAR4K_VA + 4096 - 24
  jr t0

  page_tables
  tohost_section
