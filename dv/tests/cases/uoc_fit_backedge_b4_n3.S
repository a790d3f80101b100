# 3 window-aligned blocks of 4 instructions 32 bytes apart, jumps forward and a conditional branch back
  .equ BLOCKS, 3
  .equ LENGTH, 4
  .equ STRIDE, 32
  .equ FIRST, 0x10000
  .equ CONDITIONAL, 0
#include "taken_loop.inc"
