# fence.i while the fill of the patched line is still in flight

#include "test.h"

#define ROUNDS 40

  # One round in two fresh lines: the store and the fence end the first line,
  # so the fetch that runs ahead asks for the second line, whose first
  # instruction the store rewrites as addi a0, a0, round, before the store
  # retires, and the fence finds that fill on the bus
  .macro ROUND
  .balign 64
  slli t3, s3, 20
  lui t2, 0x50
  addi t2, t2, 0x513
  add t2, t2, t3
  .rept 8
  nop
  .endr
  la t1, 1f
  sw t2, 0(t1)
  fence.i
1:
  addi a0, a0, 0
  add s2, s2, a0
  addi s3, s3, -1
  .endm

  .section .text.init, "ax"
  .option norvc
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  li s3, ROUNDS
  li a0, 0
  li s2, 0
  .rept ROUNDS
  ROUND
  .endr

  # Sum of the running totals, the squares 1 to ROUNDS
  li t0, ROUNDS * (ROUNDS + 1) * (2 * ROUNDS + 1) / 6
  bne s2, t0, fail
  TEST_PASS
fail:
  TEST_FAIL 1
