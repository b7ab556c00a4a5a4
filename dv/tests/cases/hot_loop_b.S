# Hot loop mixing 16- and 32-bit instructions, two streams per iteration

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  li s0, 1500
  li a0, 0
  li a1, 1
  li a2, 5
  .balign 64
loop:
  c.add a0, a1
  xor a3, a0, a2
  c.slli a3, 2
  or a4, a3, a1
  c.addi a1, 3
  sub a5, a4, a0
  c.mv a6, a5
  andi a6, a6, 0x3ff
  c.andi a4, 15
  beqz a4, skip
  # Second stream of the iteration starts at the branch target
  add a2, a2, a6
  c.srli a2, 1
  xor a7, a2, a5
  c.add a0, a7
  addi a3, a3, 100
  c.addi a5, -1
  srli t0, a3, 3
  add a0, a0, t0
skip:
  add a2, a2, a0
  c.addi a2, 1
  xor t1, a2, a1
  c.add a0, t1
  addi a5, a5, 200
  c.andi a0, 31
  or t2, a0, a5
  addi s0, s0, -1
  bnez s0, loop
  TEST_PASS
