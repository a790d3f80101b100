# 8 blocks of 4 instructions 96 bytes apart from byte 20 of a window, each spanning two windows
  .equ BLOCKS, 8
  .equ LENGTH, 4
  .equ STRIDE, 96
  .equ FIRST, 0x10014
  .equ CONDITIONAL, 0
#include "taken_loop.inc"
