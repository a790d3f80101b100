# a loop runs a patchable routine, rewrites its increment and executes FENCE.I
  .section .text.init
  .globl _start
_start:
  li s0, 0
  li s1, 40
  la s2, patch_site
  li s3, 0x00150513
  li s4, 0x00250513

run:
  jal ra, routine
  add s0, s0, a0

  andi t0, s1, 1
  beqz t0, use_two
  sw s3, 0(s2)
  j patched
use_two:
  sw s4, 0(s2)
patched:
  fence.i
  addi s1, s1, -1
  bnez s1, run

  la t0, tohost
  li t1, 1
  sd t1, 0(t0)
hang:
  j hang

  .balign 64
  .option push
  .option norvc
routine:
  li a0, 0
  li t2, 12
loop:
patch_site:
  addi a0, a0, 1
  addi t2, t2, -1
  bnez t2, loop
  ret
  .option pop

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
