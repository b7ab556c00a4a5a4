# Indirect jumps to short cases, picked by a xorshift sequence

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  la s2, cases
  li s0, 2000
  li s1, 0x5bd1e995
  li a0, 0

dispatch:
  # Step the sequence
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0

  # Jump to one of four cases, eight bytes apart
  andi t1, s1, 3
  slli t1, t1, 3
  add t1, s2, t1
  jr t1

  .balign 8
cases:
  addi a0, a0, 1
  j next
  .balign 8
  c.addi a0, 2
  j next
  .balign 8
  xori a0, a0, 5
  j next
  .balign 8
  c.slli a0, 1
  j next
  .balign 8
next:
  addi s0, s0, -1
  bnez s0, dispatch
  TEST_PASS
