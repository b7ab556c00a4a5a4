# Loop of five blocks, each ending in a taken branch to the next, mostly 16-bit code

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  li s0, 900
  li a0, 4
  li a1, 6
  li a2, 10
  li a3, 12
  li s1, 3
  j block1

  .balign 64
  .skip 12
block1:
  c.add a0, a1
  c.addi a1, 3
  c.slli a2, 1
  xor a4, a2, a0
  c.andi a4, 31
  c.mv a5, a4
  add a3, a3, a5
  c.srli a3, 1
  c.addi a0, 5
  c.or a2, a3
  c.bnez s1, block2

  .balign 16
  .skip 10
block2:
  addi a4, a4, 44
  c.add a4, a2
  c.mv a6, a4
  xor a7, a6, a1
  c.slli a7, 2
  sub a0, a7, a3
  andi a0, a0, 63
  add a1, a1, a0
  bne s1, zero, block3

  .balign 64
  .skip 40
block3:
  c.li a5, 7
  c.add a5, a0
  xor a2, a2, a5
  c.srli a2, 1
  or a6, a6, a2
  c.addi a3, 9
  andi a3, a3, 0x3ff
  c.and a4, a3
  c.add a1, a6
  addi a0, a0, 1
  c.addi a1, 1
  c.mv a5, a1
  c.xor a5, a0
  blt zero, s1, block4

  .balign 32
  .skip 18
block4:
  c.add a2, a3
  slli t0, a2, 3
  c.addi a4, -1
  xor t0, t0, a4
  c.andi a4, 15
  add a5, a5, t0
  c.mv a6, a5
  srli a6, a6, 2
  c.bnez s1, block5

  .balign 16
  .skip 2
block5:
  c.addi a0, 2
  c.add a3, a0
  xor a4, a4, a3
  c.slli a4, 1
  c.mv a7, a4
  and a5, a7, a2
  c.or a1, a5
  c.andi a1, 31
  addi s0, s0, -1
  bnez s0, block1
  TEST_PASS
