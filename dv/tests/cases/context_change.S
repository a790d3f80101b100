#include "case.inc"

# context changes: PMP writes, mret to S and U mode, satp ASID changes and
# bare mode from S mode, a U-mode fetch from a page without U (page fault), and
# sret to U mode
#define UPAGE_VA (FAR4K_VA + 0x2000)

  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  sv39_tables
  pte level0, 2, 0x80302000, PTE_LEAF | PTE_U
  satp_on 1
  li s0, 0
  enter_s s_code

s_code:
  addi t2, t2, 1
  csrr t0, satp
  li t1, 3 << 44
  xor t0, t0, t1
  csrw satp, t0
  addi t2, t2, 1
  csrw satp, zero
  addi t2, t2, 1
  csrw satp, t0
  addi t2, t2, 1
  ecall

s_again:
  li t0, 0x100
  csrc sstatus, t0
  li t0, UPAGE_VA
  csrw sepc, t0
  sret

s_only:
  addi t2, t2, 1
  ecall

  .balign 4
m_trap:
  addi s0, s0, 1
  csrr t0, mcause
  li t1, 1
  beq s0, t1, phase1
  li t1, 2
  beq s0, t1, phase2
  li t1, 3
  beq s0, t1, phase3
  li t1, 4
  beq s0, t1, phase4
  j bad

# ecall from S: widen PMP with a second entry, then mret to U mode
phase1:
  li t1, 9
  bne t0, t1, bad
  la t0, _start
  srli t0, t0, 2
  ori t0, t0, 0x1ff
  csrw pmpaddr1, t0
  li t0, 0x1f1f
  csrw pmpcfg0, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  li t0, UPAGE_VA
  csrw mepc, t0
  mret

# ecall from U: send U mode to a page it may not fetch from
phase2:
  li t1, 8
  bne t0, t1, bad
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, s_only
  csrw mepc, t0
  mret

# instruction page fault in U mode, then back to S mode for an sret to U
phase3:
  li t1, 12
  bne t0, t1, bad
  csrr t0, mtval
  la t1, s_only
  bne t0, t1, bad
  enter_s s_again

phase4:
  li t1, 8
  bne t0, t1, bad
  pass
bad:
  fail 2

  .section .far4k, "ax"
  .org 0x2000
  addi a1, a1, 1
  addi a1, a1, 1
  ecall

  page_tables
  tohost_section
