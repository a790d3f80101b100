# a two-instruction loop trained under a stalling back end: six commits a cycle
# pass several one-block iterations while training takes one entry per cycle
  .section .text.init
  .globl _start
_start:
  li s0, 3000
  .balign 32
loop:
  addi s0, s0, -1
  bnez s0, loop

  li s0, 200
  .balign 32
outer:
  li s1, 7
inner:
  addi s1, s1, -1
  bnez s1, inner
  addi s0, s0, -1
  bnez s0, outer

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
