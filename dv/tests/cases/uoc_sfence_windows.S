#include "case.inc"
#include "two_spaces.inc"

# windows at FAR4K_VA are resident under ASID 1 and ASID 2; S mode remaps the
# page and fences by address, by ASID, and by both, and each call must run the
# code of the new mapping
  two_spaces_start

s_main:
  both_spaces 6

  # ASID 1 to the third page, fenced by address for every ASID
  pte level0, 0, 0x80302000, PTE_LEAF
  li t2, FAR4K_VA
  sfence.vma t2, zero
  both_spaces 6

  # ASID 2 to the fourth page, fenced by ASID
  pte level0b, 0, 0x80303000, PTE_LEAF
  li t2, 2
  sfence.vma zero, t2
  both_spaces 6

  # ASID 1 back to the first page, fenced by address and ASID
  pte level0, 0, 0x80300000, PTE_LEAF
  li t2, FAR4K_VA
  li t3, 1
  sfence.vma t2, t3
  both_spaces 6
  ecall

  two_spaces_end 6 * 11 + 6 * 110 + 6 * 1100 + 6 * 1001

  .section .far4k, "ax"
  .rept 5
  addi t4, t4, 1
  .endr
  addi s1, s1, 1
  ret

  .balign 4096
  .rept 5
  addi t4, t4, 2
  .endr
  addi s1, s1, 10
  ret

  .balign 4096
  .rept 5
  addi t4, t4, 3
  .endr
  addi s1, s1, 100
  ret

  .balign 4096
  .rept 5
  addi t4, t4, 4
  .endr
  addi s1, s1, 1000
  ret

  two_spaces_tables
  tohost_section
