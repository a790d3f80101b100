#include "case.inc"
#include "two_spaces.inc"

# S mode switches between ASID 0xf1 and bare mode. Each stub page ends with
# csrw satp, zero, so the page after it is fetched under 0xf1 while the write
# is in flight, and then runs untranslated. Bare mode walks nothing, so a fault
# record kept from a walk of the bare root would still be there when the page
# is called under 0xf1 again. The stubs and pages are mapped flat with 4 KiB
# leaves under 0xf1.
#define STUB(k) (0x80200000+(2*(k))*0x1000)
#define TARGET(k) (0x80200000+(2*(k)+1)*0x1000)
#define PAGES 12
#define ROUNDS 3

  .macro through_stub k
  li t0, STUB(\k) + 0xfe0
  jalr ra, 0(t0)
  .endm

  .macro call_target k
  li t0, TARGET(\k)
  jalr ra, 0(t0)
  .endm

  .macro to_bare k
  csrw satp, s2
  through_stub \k
  csrw satp, s2
  call_target \k
  .endm

  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  pte_table root, 2, level1
  pte level1, 0, 0x80000000, PTE_LEAF
  pte_table level1, 1, level0
  .set page, 0
  .rept PAGES
  pte level0, page, (0x80200000+page*0x1000), PTE_LEAF
  .set page, page + 1
  .endr
  satp_value s2, root, 0xf1
  li s5, 0
  li s1, 0
  enter_s s_main

s_main:
  li s9, ROUNDS
round:
  sfence.vma
  .irp k, 0, 1, 2, 3, 4, 5
  to_bare \k
  .endr
  addi s9, s9, -1
  bnez s9, round
  ecall

  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 9
  bne t0, t1, bad
  li t0, ROUNDS * 2 * (1 + 2 + 3 + 4 + 5 + 6)
  bne s1, t0, bad
  pass
bad:
  fail 2

  .section .far2m, "ax"
  .irp k, 0, 1, 2, 3, 4, 5
  .org (2 * \k) * 0x1000 + 0xfe0
  .rept 7
  addi t4, t4, 1
  .endr
  csrw satp, s5
  .org (2 * \k + 1) * 0x1000
  addi s1, s1, \k + 1
  ret
  .endr

  page_tables
  tohost_section
