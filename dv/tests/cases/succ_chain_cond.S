# succ_chain with every jump replaced by a conditional branch that is always
# taken, so each block shifts one bit into the global history and a successor
# hint must carry that update to avoid an s1 override. Every block is four
# instructions without padding, because an alignment directive makes the
# assembler expand the longer branches into a branch and a jump.
  .equ BLOCKS, 200
  .equ STRIDE, 7
  .equ ITERATIONS, 40

  .altmacro
  .macro jump_to q
  beqz zero, b\q
  .endm

  .macro block p
b\p:
  .if \p == 100
  andi t3, s0, 3
  bnez t3, 1f
  addi t4, t4, 1
1:
  jump_to %((\p + STRIDE) % BLOCKS)
  .elseif ((\p + STRIDE) % BLOCKS) == 0
  addi t0, t0, 1
  addi s0, s0, -1
  beqz s0, done
  beqz zero, b0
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
