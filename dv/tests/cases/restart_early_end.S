# Back-end restarts whose predicted stream ends inside the first window, with the next line not cached

#include "test.h"

  # A random branch to X at the given offset of the line, whose own branch
  # picks the path; the not-taken path runs into the next line
  .macro BLOCK name, offset, bit, next
  .balign 64
\name:
1:
  srli t1, s1, \bit
  andi t2, t1, 2
  andi t1, t1, 1
  bnez t1, 2f
  j \next
  .org 1b + \offset
2:
  c.addi a0, 1
  beqz t2, 3f
  c.addi a1, 1
  addi a2, a2, 3
  .balign 64
  addi a3, a3, 5
  j \next
3:
  addi a4, a4, 1
  j \next
  .endm

  .section .text.init, "ax"
  .option norelax
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  li s0, 100
  li s1, 0x3c6ef372fe94f82b
  li a0, 0

  # Flush the cache, step the sequence and run the blocks
iteration:
  fence.i
  slli t0, s1, 13
  xor s1, s1, t0
  srli t0, s1, 7
  xor s1, s1, t0
  slli t0, s1, 17
  xor s1, s1, t0
  j block_a

  BLOCK block_a, 0x30, 3, block_b
  BLOCK block_b, 0x34, 11, block_c
  BLOCK block_c, 0x36, 19, block_d
  BLOCK block_d, 0x38, 27, block_e
  BLOCK block_e, 0x3a, 35, block_f
  BLOCK block_f, 0x3c, 43, next

next:
  addi s0, s0, -1
  bnez s0, iteration
  TEST_PASS
fail:
  TEST_FAIL 1
