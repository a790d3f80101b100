# 8 blocks of 8 instructions 32 bytes apart from byte 4 of a window, so each block ends in the next window
  .equ BLOCKS, 8
  .equ LENGTH, 8
  .equ STRIDE, 32
  .equ FIRST, 0x10004
  .equ CONDITIONAL, 0
#include "taken_loop.inc"
