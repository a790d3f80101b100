#include "case.inc"
#include "two_spaces.inc"

# the taken jump trained under ASID 1 ends its block at parcel 13; under
# ASID 2 parcel 13 ends a LUI that is fused with the ADDI after it, so the
# stale end falls inside a fused pair of a warm window
  two_spaces_start

s_main:
  both_spaces 24
  ecall

  two_spaces_end 24 * (7 + 9)

  .section .far4k, "ax"
  .rept 6
  addi s1, s1, 1
  .endr
  j 1f
  addi s1, s1, 100
  .balign 64
1:
  addi s1, s1, 1
  ret

  .balign 4096
  .rept 6
  addi s1, s1, 1
  .endr
  lui a0, 0x12
  addi a0, a0, 0x345
  li t0, 0x12345
  bne a0, t0, 2f
  addi s1, s1, 3
2:
  ret

  two_spaces_tables
  tohost_section
