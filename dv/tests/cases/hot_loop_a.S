# Hot loop of 32-bit instructions, fourteen per taken branch

#include "test.h"

  .section .text.init, "ax"
  .option norvc
  .globl _start
_start:
  li s0, 2000
  li a0, 0
  li a1, 1
  li a2, 3
  .balign 64
loop:
  add a0, a0, a1
  xor a3, a0, a2
  slli a4, a3, 3
  or a5, a4, a1
  sub a6, a5, a0
  addi a1, a1, 7
  andi a7, a6, 0x7ff
  add a2, a2, a7
  srli t0, a2, 2
  xor t1, t0, a5
  add a0, a0, t1
  addiw a3, a3, 11
  addi s0, s0, -1
  bnez s0, loop
  TEST_PASS
