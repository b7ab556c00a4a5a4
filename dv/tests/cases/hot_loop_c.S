# Nested hot loops, the inner one nine instructions per taken branch

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  li s0, 120
  li a0, 0
  li a1, 1
outer:
  li s1, 16
  addi a1, a1, 3
  xor a2, a0, a1
inner:
  add a0, a0, a2
  slli a3, a0, 2
  xor a4, a3, a1
  c.add a0, a4
  andi a5, a0, 0x7ff
  or a2, a2, a5
  addi a2, a2, -100
  addi s1, s1, -1
  bnez s1, inner
  srli a6, a0, 5
  c.add a1, a6
  addi a0, a0, 77
  andi a0, a0, 0x3ff
  xor a7, a0, a1
  add a1, a1, a7
  addi s0, s0, -1
  bnez s0, outer
  TEST_PASS
