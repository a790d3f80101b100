#include "case.inc"

# ecall and an illegal instruction as the first instruction of a block reached
# by a taken branch; run with --interrupts and --debug-halts so that some
# interrupts also name the first micro-op of a block
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  li s0, 25
  li s1, 0
  li s2, 0
loop:
  j at_ecall
back_ecall:
  j at_illegal
back_illegal:
  addi s0, s0, -1
  bnez s0, loop
  li t0, 25
  bne s1, t0, bad
  bne s2, t0, bad
  pass
bad:
  fail 2

  .balign 32
at_ecall:
  ecall
  j back_ecall

  .balign 32
at_illegal:
  .word 0x0000000b
  j back_illegal

  .balign 64
  .balign 4
m_trap:
  csrr t0, mcause
  li t1, 11
  beq t0, t1, 1f
  li t1, 2
  bne t0, t1, bad
  csrr t0, mtval
  li t1, 0x0000000b
  bne t0, t1, bad
  addi s2, s2, 1
  j 2f
1:
  addi s1, s1, 1
2:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret

  tohost_section
