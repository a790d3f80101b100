# 20 blocks of 4 instructions 64 bytes apart, every window in an even set
  .equ BLOCKS, 20
  .equ LENGTH, 4
  .equ STRIDE, 64
  .equ FIRST, 0x10000
  .equ CONDITIONAL, 0
#include "taken_loop.inc"
