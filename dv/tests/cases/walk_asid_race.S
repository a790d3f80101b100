#include "case.inc"
#include "two_spaces.inc"

# ASIDs 0xf1 and 0x5f map the same virtual pages to different code, with no
# SFENCE.VMA between them. Each stub page is mapped alike in both spaces and
# ends with csrw satp, so the page after it is fetched under the old space
# while the write is in flight. The target is then called under the old space
# again, so a walk kept under the wrong ASID delivers the other space's code.
# Targets 6 to 9 are mapped in one space only, so a fault record kept under
# the wrong ASID would show too.
#define STUB_VA(k) (FAR4K_VA+(2*(k))*0x1000)
#define TARGET_VA(k) (FAR4K_VA+(2*(k)+1)*0x1000)
#define STUB_PA(k) (0x80300000+(2*(k))*0x1000)
#define TARGET_PA_F1(k) (0x80300000+(2*(k)+1)*0x1000)
#define TARGET_PA_5F(k) (0x80320000+(2*(k)+1)*0x1000)
#define ROUNDS 3
#define SUM_A (1 + 2 + 3 + 4 + 5 + 6 + 7 + 10)
#define SUM_B (64 * (1 + 2 + 3 + 4 + 5 + 6 + 8 + 9) + 8)

  .macro map_stub k
  pte level0, (2*\k), STUB_PA(\k), PTE_LEAF
  pte level0b, (2*\k), STUB_PA(\k), PTE_LEAF
  .endm

  .macro map_f1 k
  pte level0, (2*\k+1), TARGET_PA_F1(\k), PTE_LEAF
  .endm

  .macro map_5f k
  pte level0b, (2*\k+1), TARGET_PA_5F(\k), PTE_LEAF
  .endm

  # s5 holds the satp that the stub writes, s6 and s7 the resume point and
  # address of an expected page fault
  .macro through_stub k
  la s6, .Lresume\@
  li s7, TARGET_VA(\k)
  li t0, STUB_VA(\k) + 0xfe0
  jalr ra, 0(t0)
.Lresume\@:
  .endm

  .macro call_target k
  la s6, .Lresume\@
  li s7, TARGET_VA(\k)
  li t0, TARGET_VA(\k)
  jalr ra, 0(t0)
.Lresume\@:
  .endm

  # from 0xf1 to 0x5f through the stub, then the target under 0xf1
  .macro forward k
  csrw satp, s2
  mv s5, s3
  through_stub \k
  csrw satp, s2
  call_target \k
  .endm

  .macro reverse k
  csrw satp, s3
  mv s5, s2
  through_stub \k
  csrw satp, s3
  call_target \k
  .endm

  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  pte root, 2, 0x80000000, PTE_LEAF
  pte_table root, 1, level1
  pte_table level1, 1, level0
  pte root2, 2, 0x80000000, PTE_LEAF
  pte_table root2, 1, level1b
  pte_table level1b, 1, level0b
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9
  map_stub \k
  .endr
  .irp k, 0, 1, 2, 3, 4, 5, 6, 9
  map_f1 \k
  .endr
  .irp k, 0, 1, 2, 3, 4, 5, 7, 8
  map_5f \k
  .endr
  satp_value s2, root, 0xf1
  satp_value s3, root2, 0x5f
  csrw satp, s2
  sfence.vma
  li s1, 0
  li s8, 0
  enter_s s_main

s_main:
  li s9, ROUNDS
round:
  sfence.vma
#ifdef FAULT_PAGES_FIRST
  forward 6
  reverse 7
  forward 8
  reverse 9
#endif
  forward 0
  forward 1
  forward 2
  reverse 3
  reverse 4
  reverse 5
#ifndef FAULT_PAGES_FIRST
  forward 6
  reverse 7
  forward 8
  reverse 9
#endif
  addi s9, s9, -1
  bnez s9, round
  ecall

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 12
  bne t0, t1, not_fault
  csrr t0, mtval
  bne t0, s7, bad
  csrr t0, mepc
  bne t0, s7, bad
  addi s8, s8, 1
  csrw mepc, s6
  mret
not_fault:
  li t1, 9
  bne t0, t1, bad
  li t0, ROUNDS * (SUM_A + SUM_B)
  bne s1, t0, bad
  li t0, ROUNDS * 4
  bne s8, t0, bad
  pass
bad:
  fail 2

  # stubs and the targets of 0xf1, then the targets of 0x5f
  .section .far4k, "ax"
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9
  .org (2 * \k) * 0x1000 + 0xfe0
  .rept 7
  addi t4, t4, 1
  .endr
  csrw satp, s5
  .org (2 * \k + 1) * 0x1000
  addi s1, s1, \k + 1
  ret
  .endr
  .irp k, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9
  .org 0x20000 + (2 * \k + 1) * 0x1000
  addi s1, s1, 64 * (\k + 1)
  addi s1, s1, 1
  ret
  .endr

  two_spaces_tables
  tohost_section
