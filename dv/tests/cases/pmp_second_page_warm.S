#include "case.inc"

# an S-mode loop without translation crosses a page with a 32-bit instruction
# on the boundary; once its windows are warm, M mode removes execute from the
# second page through a NAPOT entry, so the straddler must fault there
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  la s8, second_page
  srli t0, s8, 2
  ori t0, t0, 0x1ff
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr1, t0
  li t0, (0x1f << 8) | 0x1f
  csrw pmpcfg0, t0
  li s0, 30
  li s1, 0
  li s5, 0
  enter_s loop

  .balign 4
m_trap:
  csrr t0, mcause
  bnez s5, faulted
  li t1, 9
  bne t0, t1, bad
  li t0, 0xff
  csrc pmpcfg0, t0
  li t0, 0x19
  csrs pmpcfg0, t0
  li s5, 1
  li s0, 30
  la t0, loop
  csrw mepc, t0
  mret
faulted:
  li t1, 1
  bne t0, t1, bad
  csrr t0, mtval
  bne t0, s8, bad
  csrr t0, mepc
  addi t1, s8, -2
  bne t0, t1, bad
  li t0, 30 * 13 + 6
  bne s1, t0, bad
  pass
bad:
  fail 2

  .balign 4096
  .skip 4096 - 24
loop:
  .rept 5
  addi s1, s1, 1
  .endr
  rvc c.addi s1, 1
  addi s1, s1, 1
second_page = . - 2
  .rept 6
  addi s1, s1, 1
  .endr
  addi s0, s0, -1
  bnez s0, loop
  ecall
  .balign 4096

  tohost_section
