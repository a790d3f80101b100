#include "case.inc"

# Jumps to targets that are not fetched. Bits 63 to 41 that are not a sign
# extension of bit 40 must reach the trap value whole, in bare M mode (access
# fault) and in Sv39 S mode (page fault), beside targets that only bit 40 or
# bit 38 makes bad.
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  sv39_tables
  li s0, 0
  li s1, 0x20000000000
  jr s1

  .balign 4
m_trap:
  csrr t0, mcause
  csrr t1, mtval
  bne t1, s1, bad
  li t2, 1
  li t3, 2
  bltu s0, t3, check
  li t2, 12
check:
  bne t0, t2, bad
  addi s0, s0, 1
  li t3, 1
  beq s0, t3, second
  li t3, 2
  beq s0, t3, third
  li t3, 3
  beq s0, t3, fourth
  pass

second:
  li s1, 0xffffff0000000000
  jr s1

third:
  satp_on 1
  li s1, 0x20000000040
  enter_s s_jump

fourth:
  li s1, 0x4000000000
  enter_s s_jump

bad:
  fail 2

  .balign 4
s_jump:
  jr s1

  page_tables
  tohost_section
