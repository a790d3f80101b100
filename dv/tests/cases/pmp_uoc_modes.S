#include "case.inc"

#define PMP_R 0x01
#define PMP_X 0x04
#define PMP_TOR 0x08
#define PMP_NAPOT 0x18
#define PMP_L 0x80

# a function on its own page runs warm in S mode, loses execute through a
# NAPOT entry, gets it back, loses it in U mode through a TOR pair, and finally
# loses it in M mode through a locked TOR pair; s7 counts the phases
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0
  li s1, 0
  li s7, 0
  la s8, target

  # entry 0 NAPOT over the target page with RX, entry 7 everything
  srli t0, s8, 2
  ori t0, t0, 0x1ff
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr7, t0
  li t0, ((PMP_NAPOT | 0x1f) << 56) | (PMP_NAPOT | PMP_R | PMP_X)
  csrw pmpcfg0, t0
  enter_s s_warm

s_warm:
  li s0, 8
1:
  jalr ra, 0(s8)
  addi s0, s0, -1
  bnez s0, 1b
  ecall

s_again:
  jalr ra, 0(s8)
  ecall

u_call:
  jalr ra, 0(s8)
  ecall

  .balign 4
m_trap:
  csrr t0, mcause
  csrr t1, mtval
  addi s7, s7, 1
  li t2, 1
  beq s7, t2, phase_remove
  li t2, 2
  beq s7, t2, phase_add
  li t2, 3
  beq s7, t2, phase_user
  li t2, 4
  beq s7, t2, phase_locked
  li t2, 5
  beq s7, t2, phase_done
  j bad

  # warm calls done: execute removed from the target page
phase_remove:
  li t2, 9
  bne t0, t2, bad
  li t0, 0xff
  csrc pmpcfg0, t0
  li t0, PMP_NAPOT | PMP_R
  csrs pmpcfg0, t0
  la t0, s_again
  csrw mepc, t0
  mret

  # the call faulted: execute added back
phase_add:
  li t2, 1
  bne t0, t2, bad
  bne t1, s8, bad
  li t0, PMP_X
  csrs pmpcfg0, t0
  la t0, s_again
  csrw mepc, t0
  mret

  # the call ran: TOR pair 1-2 over the target page without execute, in U mode
phase_user:
  li t2, 9
  bne t0, t2, bad
  csrw pmpcfg0, zero
  srli t0, s8, 2
  csrw pmpaddr1, t0
  li t1, 4096 >> 2
  add t0, t0, t1
  csrw pmpaddr2, t0
  li t0, ((PMP_NAPOT | 0x1f) << 56) | ((PMP_TOR | PMP_R) << 16)
  csrw pmpcfg0, t0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  la t0, u_call
  csrw mepc, t0
  mret

  # the U-mode call faulted: lock the TOR pair so that it binds M mode too
phase_locked:
  li t2, 1
  bne t0, t2, bad
  bne t1, s8, bad
  li t0, (PMP_TOR | PMP_R | PMP_L) << 16
  csrs pmpcfg0, t0
  jalr ra, 0(s8)
  j bad

phase_done:
  li t2, 1
  bne t0, t2, bad
  bne t1, s8, bad
  li t0, 8 + 1
  bne s1, t0, bad
  pass
bad:
  fail 2

  .balign 4096
target:
  .rept 6
  addi t3, t3, 1
  .endr
  addi s1, s1, 1
  ret
  .balign 4096

  tohost_section
