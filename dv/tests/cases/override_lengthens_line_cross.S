# a block that crosses a line alternates between ending at a taken branch and
# falling through into the next line, so the micro-BTB and s1 disagree on its end
# each time the bimodal counter flips
  .section .text.init
  .globl _start
_start:
  li s0, 24
phase:
  andi a0, s0, 4
  li s1, 20
  j entry

  .option push
  .option norvc
  .balign 64
  .rept 10
  nop
  .endr
entry:
  addi s1, s1, -1
  beqz s1, done
  bnez a0, entry
  addi t0, t0, 1
  addi t1, t1, 1
  addi t2, t2, 1
  addi t3, t3, 1
  addi t4, t4, 1
  j entry
done:
  addi s0, s0, -1
  bnez s0, phase
  .option pop

  la t0, tohost
  li t1, 1
  sd t1, 0(t0)
hang:
  j hang

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
