# A ring of one- and two-instruction blocks joined by taken jumps

#include "test.h"

  .macro BLOCK next
  addi a0, a0, 1
  j \next
  .endm

  .macro CBLOCK next
  c.addi a1, 1
  c.xor a0, a1
  c.j \next
  .endm

  .section .text.init, "ax"
  .globl _start
_start:
  li s0, 1500
  li a0, 0
  li a1, 0

ring:
  BLOCK r1
r3:
  CBLOCK r4
r1:
  BLOCK r2
r5:
  BLOCK r6
r2:
  CBLOCK r3
r7:
  BLOCK r8
r4:
  BLOCK r5
r6:
  CBLOCK r7
r8:
  addi s0, s0, -1
  bnez s0, ring
  TEST_PASS
