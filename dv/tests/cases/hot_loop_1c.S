# Hot loop whose first instruction sits at a window offset of 0x1c

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  li s0, 1800
  li a0, 0
  li a1, 9
  li a2, 2
  j loop
  .balign 64
  .skip 0x1c
loop:
  # The first 32-bit instruction straddles into the next window
  addi a0, a0, 321
  xor a3, a0, a1
  c.addi a1, 1
  slli a4, a3, 1
  or a5, a4, a2
  c.add a2, a5
  andi a6, a2, 0x1ff
  sub a7, a6, a0
  c.mv t0, a7
  add a0, a0, t0
  srli t1, a0, 4
  xor a1, a1, t1
  addi s0, s0, -1
  bnez s0, loop
  TEST_PASS
