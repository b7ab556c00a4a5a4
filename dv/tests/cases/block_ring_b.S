# Loop of five blocks, each ending in a taken branch to the next, with short blocks first

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  li s0, 900
  li a0, 2
  li a1, 4
  li a2, 6
  li a3, 8
  li s1, 1
  j block1

  .balign 64
  .skip 28
block1:
  c.add a0, a1
  xor a4, a0, a3
  c.slli a4, 3
  add a5, a4, a2
  c.addi a1, 7
  andi a5, a5, 0x7ff
  sub a2, a5, a1
  c.bnez s1, block2

  .balign 16
  .skip 4
block2:
  addi a3, a3, 3
  c.mv a6, a3
  srli a7, a6, 2
  c.add a0, a7
  xor t0, a0, a6
  or a2, a2, t0
  andi a2, a2, 63
  slli t1, a2, 1
  add a1, a1, t1
  bgeu a1, zero, block3

  .balign 32
block3:
  c.li a4, 12
  xor a4, a4, a0
  add a5, a5, a4
  c.srli a5, 2
  sub a6, a5, a2
  c.addi a0, 11
  andi a0, a0, 0xff
  or t2, a6, a1
  c.mv a7, t2
  addi a3, a3, -5
  xori a1, a1, 0x33
  blt zero, s1, block4

  .balign 16
  .skip 14
block4:
  add a2, a2, a0
  c.addi a2, 1
  xor t3, a2, a3
  c.slli t3, 1
  srli a6, t3, 4
  c.add a1, a6
  andi a1, a1, 0x3ff
  or a4, a4, a1
  addi a5, a5, 21
  c.andi a4, 7
  beq s1, s1, block5

  .balign 64
  .skip 48
block5:
  xor a0, a0, a5
  c.addi a3, 2
  add t4, a3, a0
  c.mv a7, t4
  sub a5, a7, a2
  c.srli a5, 3
  andi a5, a5, 0x1ff
  c.add a2, a7
  addi a1, a1, 9
  slli t5, a1, 2
  xor a6, t5, a0
  c.addi a0, 3
  addi s0, s0, -1
  bnez s0, block1
  TEST_PASS
