#include "case.inc"
#include "two_spaces.inc"

# the BTB carries no ASID, so the taken jump trained at FAR4K_VA under ASID 1
# is predicted for straight-line code at the same address under ASID 2, whose
# micro-op cache window is already built
  two_spaces_start

s_main:
  both_spaces 24
  ecall

  two_spaces_end 24 * (4 + 16)

  # ASID 1: a taken jump ends the first block at parcel 7
  .section .far4k, "ax"
  addi s1, s1, 1
  addi s1, s1, 1
  addi s1, s1, 1
  j 1f
  addi s1, s1, 100
  addi s1, s1, 100
  addi s1, s1, 100
  addi s1, s1, 100
  .balign 64
1:
  addi s1, s1, 1
  ret

  # ASID 2: no branch at parcel 7
  .balign 4096
  .rept 16
  addi s1, s1, 1
  .endr
  ret

  two_spaces_tables
  tohost_section
