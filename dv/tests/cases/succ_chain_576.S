# 576 taken blocks of 4 instructions, the most the micro-op cache holds, each
# jumping 7 blocks ahead, so the successor table holds the whole loop
  .equ BLOCKS, 576
  .equ STRIDE, 7
  .equ ITERATIONS, 20

  .altmacro
  .macro jump_to q
  j b\q
  .endm

  .macro block p
  .balign 16
b\p:
  .if ((\p + STRIDE) % BLOCKS) == 0
  addi t0, t0, 1
  addi s0, s0, -1
  beqz s0, done
  j b0
  .else
  addi t0, t0, 1
  addi t1, t1, 2
  addi t2, t2, 3
  jump_to %((\p + STRIDE) % BLOCKS)
  .endif
  .endm

  .section .text.init
  .globl _start
_start:
  li s0, ITERATIONS
  j b0
  .option push
  .option norvc
  .balign 64
  .set position, 0
  .rept BLOCKS
  block %position
  .set position, position + 1
  .endr
  .option pop

done:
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
