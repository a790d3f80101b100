# a short loop for the gate-level run, decoded on its first passes and streamed from the
# micro-op cache after: 32- and 16-bit instructions, fused LUI and AUIPC pairs, a call and
# its return, a jump and a loop branch
  .equ ITERATIONS, 300
  .include "kernel.inc"
  kernel_start

  lui a0, 0x12345
  addi a0, a0, 0x678
  addi t0, t0, 1
  add t1, t1, t0
  xori t2, t2, 5
  slli t3, t2, 3
  addw t4, t4, t1
  j 1f

  .balign 32
1:
  .option push
  .option rvc
  c.addi a1, 1
  c.add a2, a1
  c.mv a3, a2
  c.slli a3, 2
  .option pop
  auipc a4, 0
  addi a4, a4, 16
  jal ra, 2f
  addi s0, s0, -1
  bnez s0, top
  j 3f

  .balign 32
2:
  addi a5, a5, 3
  sub t5, t5, a5
  ret

  .balign 32
3:
  kernel_end
