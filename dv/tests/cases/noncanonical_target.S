#include "case.inc"

# jumps to targets that do not sign-extend from bit 40, and to ones that do but
# are not valid addresses, without and with Sv39; Spike reports each trap value
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  pmp_open
  sv39_tables
  satp_on 1
  li s7, 0
  li t0, 0xffffff0000000000
  jr t0

  .balign 4
m_trap:
  csrr t0, mcause
  csrr t1, mtval
  addi s7, s7, 1
  li t2, 1
  beq s7, t2, bare_wide
  li t2, 2
  beq s7, t2, to_sv39
  li t2, 3
  beq s7, t2, sv39_wide
  li t2, 4
  beq s7, t2, done
  j bad

  # bit 40 set and sign-extended: access fault without translation
bare_wide:
  li t2, 1
  bne t0, t2, bad
  li t2, 0xffffff0000000000
  bne t1, t2, bad
  li t0, 0x0000010000000000
  jr t0

to_sv39:
  li t2, 1
  bne t0, t2, bad
  li t2, 0x0000010000000000
  bne t1, t2, bad
  enter_s s_narrow

sv39_wide:
  li t2, 12
  bne t0, t2, bad
  li t2, 0x0000004000000000
  bne t1, t2, bad
  enter_s s_wide

done:
  li t2, 12
  bne t0, t2, bad
  li t2, 0x0000020000000000
  bne t1, t2, bad
  pass
bad:
  fail 2

  # bits 63 to 39 differ from bit 38: page fault
s_narrow:
  li t0, 0x0000004000000000
  jr t0

s_wide:
  li t0, 0x0000020000000000
  jr t0

  page_tables
  tohost_section
