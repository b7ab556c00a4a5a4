# Tiny loops with trip counts drawn from a xorshift sequence

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  li s0, 1500
  li s1, 0x2545f491
  li a0, 0
  li a1, 0

outer:
  # Step the sequence
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0

  # Inner loop of one to four turns
  andi t1, s1, 3
  addi t1, t1, 1
inner:
  addi a0, a0, 1
  addi t1, t1, -1
  bnez t1, inner

  # Two branches on random bits
  andi t2, s1, 0x10
  beqz t2, skip_a
  addi a1, a1, 1
skip_a:
  andi t2, s1, 0x20
  bnez t2, skip_b
  c.addi a1, 3
skip_b:
  addi s0, s0, -1
  bnez s0, outer
  TEST_PASS
