#include "case.inc"
#include "two_spaces.inc"

# under ASID 1 the block at FAR4K_VA + 32 starts with a taken c.j, so its BTB
# entry has a slot ending at parcel 0; under ASID 2 that parcel is the tail of
# a 32-bit instruction that starts in the block before, so the stale slot ends
# the block before its first instruction while both windows are warm
  .option norelax
  two_spaces_start

s_main:
  both_spaces 24
  ecall

  two_spaces_end 24 * (17 + 20)

  .section .far4k, "ax"
  .rept 16
  rvc c.addi s1, 1
  .endr
  rvc c.j 1f
  .rept 8
  addi s1, s1, 100
  .endr
  .balign 64
1:
  addi s1, s1, 1
  ret

  .balign 4096
  .rept 15
  rvc c.addi s1, 1
  .endr
  addi s1, s1, 1
  .rept 4
  rvc c.addi s1, 1
  .endr
  ret

  two_spaces_tables
  tohost_section
