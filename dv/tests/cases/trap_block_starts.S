#include "case.inc"

#define TRAPS 480
#define DENIED_PA 0x80380000
#define UNMAPPED_VA 0x40400000
#define NONCANONICAL_VA 0x0000004000000000

# Every trap is taken at offset 0 of its block, mostly straight after the mret
# of the previous trap, so that training has caught up with commit when the back
# end is fast. The handler's first block holds an unpredictable branch and the
# cause dispatch, and the block after each trapping one trains the bimodal base,
# the tagged tables and the indirect table.
  .section .text.init
  .globl _start
_start:
  la t0, m_trap
  csrw mtvec, t0

  # entry 0 denies execution of one page, entry 1 opens the rest
  li t0, (DENIED_PA >> 2) | 0x1ff
  csrw pmpaddr0, t0
  li t0, -1
  csrw pmpaddr1, t0
  li t0, 0x1f19
  csrw pmpcfg0, t0

  sv39_tables
  satp_on 1
  li s0, TRAPS
  li s1, 0
  la s3, cause_table
  li s4, 0
  li s5, 0x2545f4914f6cdd1d
  li s6, 0
  la s9, resume_table
  enter_s main_loop

  # s mode: an unpredictable branch, a short counted loop, then a taken jump
  # to one of two trapping blocks
  .balign 32
main_loop:
  slli t1, s5, 13
  xor s5, s5, t1
  srli t1, s5, 7
  xor s5, s5, t1
  andi t1, s5, 1
  beqz t1, 1f
  addi s6, s6, 1
1:
  li t2, 3
2:
  addi t2, t2, -1
  bnez t2, 2b
  andi t1, s5, 8
  bnez t1, 3f
  j t_ecall
3:
  j t_illegal

  .balign 32
stub_branch:
  andi t1, s5, 16
  beqz t1, 1f
  addi s6, s6, 1
1:
  j t_illegal

  .balign 32
stub_indirect:
  la t1, t_ecall_far
  jr t1

  .balign 32
t_ecall:
  ecall

  .balign 32
t_ecall_far:
  ecall

  .balign 32
t_illegal:
  .word 0x0000000b

  .balign 32
t_illegal_custom1:
  .word 0x0000002b

  # m mode, first block: a branch on the generator and the cause dispatch
  .balign 32
m_trap:
  csrr t0, mcause
  andi t1, s5, 2
  beqz t1, 1f
  addi s6, s6, 1
1:
  slli t0, t0, 3
  add t0, t0, s3
  ld t0, 0(t0)
  jr t0

h_fetch_access:
  csrr t0, mtval
  li t1, DENIED_PA
  srli t0, t0, 12
  srli t1, t1, 12
  bne t0, t1, bad
  j h_next

h_illegal:
  csrr t0, mtval
  andi t0, t0, 0x5f
  li t1, 0x0b
  bne t0, t1, bad
  j h_next

h_ecall:
  addi s1, s1, 1
  j h_next

h_fetch_page:
  csrr t0, mtval
  csrr t1, mepc
  bne t0, t1, bad

h_next:
  addi s0, s0, -1
  beqz s0, done
  slli t1, s5, 17
  xor s5, s5, t1
  andi t0, s4, 15
  slli t0, t0, 3
  add t0, t0, s9
  ld t0, 0(t0)
  addi s4, s4, 1
  csrw mepc, t0
  mret

done:
  beqz s1, bad
  pass
bad:
  fail 2

  .section .rodata
  .balign 8
cause_table:
  .dword bad
  .dword h_fetch_access
  .dword h_illegal
  .dword bad, bad, bad, bad, bad, bad
  .dword h_ecall
  .dword bad, bad
  .dword h_fetch_page
  .dword bad, bad, bad

  # where each mret resumes, most often straight at a trapping block
resume_table:
  .dword t_ecall
  .dword t_illegal
  .dword UNMAPPED_VA
  .dword DENIED_PA
  .dword main_loop
  .dword t_ecall_far
  .dword stub_branch
  .dword t_illegal_custom1
  .dword NONCANONICAL_VA
  .dword main_loop
  .dword t_illegal
  .dword DENIED_PA + 0x40
  .dword stub_indirect
  .dword t_ecall
  .dword UNMAPPED_VA + 0x100
  .dword main_loop

  page_tables
  tohost_section
