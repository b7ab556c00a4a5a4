# Loop of five blocks, each ending in a taken branch to the next, across window ends

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  li s0, 900
  li a0, 9
  li a1, 1
  li a2, 13
  li a3, 17
  li s1, 5
  j block1

  .balign 64
  .skip 56
block1:
  addi a0, a0, 321
  c.add a1, a0
  xor a4, a1, a2
  c.slli a4, 1
  or a5, a4, a3
  c.addi a2, 3
  andi a6, a5, 0x5ff
  sub a7, a6, a0
  c.mv t0, a7
  add a3, a3, t0
  srli t1, a3, 6
  xor a1, a1, t1
  bne s1, zero, block2

  .balign 32
  .skip 30
block2:
  c.addi a0, -7
  xor a2, a2, a0
  c.andi a2, 31
  add a4, a4, a2
  slli a5, a4, 3
  c.add a3, a5
  andi a3, a3, 0x7ff
  or a6, a6, a3
  c.bnez s1, block3

  .balign 16
  .skip 8
block3:
  add a0, a0, a1
  xor a5, a0, a6
  c.srli a5, 2
  addi a1, a1, 13
  c.add a2, a5
  sub t2, a2, a3
  andi a1, a1, 0x3ff
  c.mv a4, t2
  slli t3, a4, 1
  xori a3, a3, 0x99
  c.addi a4, 1
  bgtz s1, block4

  .balign 64
  .skip 38
block4:
  xor a5, a5, a0
  c.addi a5, 5
  add a6, a6, a5
  srli t4, a6, 3
  c.add a0, t4
  andi a0, a0, 0x1ff
  or a2, a2, a1
  c.andi a2, 15
  bgeu s1, zero, block5

  .balign 32
  .skip 26
block5:
  c.add a3, a2
  xor t5, a3, a4
  slli t5, t5, 2
  c.addi a1, 1
  add a7, t5, a1
  sub a6, a7, a0
  c.mv a5, a6
  andi a5, a5, 0x7ff
  addi s0, s0, -1
  bnez s0, block1
  TEST_PASS
