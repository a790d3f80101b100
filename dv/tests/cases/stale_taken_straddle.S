# a trained taken c.j is rewritten into a 32-bit add whose first parcel ends the
# predicted block; the add must be delivered whole and followed by the next parcel
  .section .text.init
  .globl _start
_start:
  li s0, 6
  la s1, site
  li s2, 0x0e33
  li s3, 0x01de
warm:
  jal ra, kernel
  addi s0, s0, -1
  bnez s0, warm

  sh s2, 0(s1)
  sh s3, 2(s1)
  fence.i

  li s0, 6
patched:
  jal ra, kernel
  addi s0, s0, -1
  bnez s0, patched

  la t0, tohost
  li t1, 1
  sd t1, 0(t0)
hang:
  j hang

  .balign 64
kernel:
  .option push
  .option norvc
  addi t0, t0, 1
  addi t1, t1, 1
  .option pop
  c.addi t2, 1
site:
  c.j target
  c.nop
  .option push
  .option norvc
  j target
  .balign 64
target:
  addi t5, t5, 1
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
