# 31 window-aligned blocks of 4 instructions 32 bytes apart, each ending in a taken conditional branch
  .equ BLOCKS, 31
  .equ LENGTH, 4
  .equ STRIDE, 32
  .equ FIRST, 0x10000
  .equ CONDITIONAL, 1
#include "taken_loop.inc"
