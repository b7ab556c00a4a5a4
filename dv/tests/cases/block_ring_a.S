# Loop of five blocks, each ending in a taken branch to the next

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  li s0, 900
  li a0, 1
  li a1, 3
  li a2, 5
  li a3, 7
  li s1, 1
  j block1

  .balign 64
block1:
  add a0, a0, a1
  c.addi a1, 1
  xor a4, a0, a2
  c.slli a4, 2
  or a5, a4, a3
  sub a2, a5, a0
  c.mv a6, a2
  andi a6, a6, 0x3ff
  ori a1, a1, 1
  bnez a1, block2

  .balign 16
  .skip 6
block2:
  c.add a0, a6
  srli a7, a0, 3
  c.addi a3, 5
  xor t0, a7, a3
  add a2, a2, t0
  c.andi a2, 31
  slli t1, a2, 4
  c.or a4, a5
  addi a3, a3, 9
  sub a0, a0, t1
  ori a4, a4, 1
  c.bnez a4, block3

  .balign 32
  .skip 10
block3:
  addi a5, a5, 17
  c.mv t2, a5
  xor t2, t2, a0
  c.srli a5, 1
  add a1, a1, t2
  andi a1, a1, 0x7ff
  c.addi a0, -3
  or t3, a1, a0
  ori t3, t3, 1
  bgtz s1, block4

  .balign 16
  .skip 2
block4:
  c.li a4, 9
  add a4, a4, a2
  xor a6, a4, a1
  c.slli a6, 1
  sub a7, a6, a3
  c.add a2, a7
  srli t4, a2, 5
  addi a1, a1, 33
  c.andi a0, 15
  add a3, a3, t4
  ori a0, a0, 2
  xori a5, a5, 0x55
  c.addi a0, 1
  bne s1, zero, block5

  .balign 64
  .skip 20
block5:
  c.add a1, a0
  xor a2, a2, a1
  andi a2, a2, 0x1ff
  c.addi a3, -1
  slli t5, a3, 2
  or a4, t5, a0
  c.mv a6, a4
  addi s0, s0, -1
  bnez s0, block1
  TEST_PASS
