# Short calls and returns, with the callee picked by a random bit

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  la sp, _stack_top
  li s0, 1800
  li s1, 0x1d872b41
  li a0, 0

loop:
  # Step the sequence
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0

  call leaf_a
  andi t1, s1, 4
  beqz t1, second
  call middle
  j next
second:
  call leaf_b
next:
  addi s0, s0, -1
  bnez s0, loop
  TEST_PASS

leaf_a:
  addi a0, a0, 1
  ret
leaf_b:
  c.addi a0, 2
  c.jr ra
middle:
  addi sp, sp, -16
  sd ra, 0(sp)
  call leaf_a
  call leaf_b
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
