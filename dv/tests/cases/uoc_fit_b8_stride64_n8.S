# 8 blocks of 8 instructions 64 bytes apart, every window in an even set
  .equ BLOCKS, 8
  .equ LENGTH, 8
  .equ STRIDE, 64
  .equ FIRST, 0x10000
  .equ CONDITIONAL, 0
#include "taken_loop.inc"
