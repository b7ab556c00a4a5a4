# Streams of exactly 128 parcels ending on a compressed branch

#include "test.h"

  .macro BLOCK
  addi a0, a0, 100
  c.addi a1, 1
  xor a2, a0, a1
  .endm

  .section .text.init, "ax"
  .option norelax
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  li s0, 60
  li a0, 0
  li a1, 0
  j long_loop

  # 25 blocks (125 parcels), a 32-bit instruction and c.bnez: 128 parcels
  .balign 64
long_loop:
  .rept 25
  BLOCK
  .endr
  # Kept 32 bits wide, where the assembler would pick c.addi
  .insn i OP_IMM, 0, s0, s0, -1
  c.bnez s0, long_loop

  # 129 parcels and more: the predictor has to cut the stream, and the cut
  # can fall inside a 32-bit instruction
  li s0, 40
  .balign 64
over_loop:
  .rept 25
  BLOCK
  .endr
  c.nop
  addi a3, a0, 200
  addi a4, a3, 300
  .insn i OP_IMM, 0, s0, s0, -1
  c.bnez s0, over_loop

  # A straight run of 300 parcels with no branch at all
  .rept 60
  BLOCK
  .endr
  li t0, 60
  beqz s0, check
  j fail
check:
  TEST_PASS
fail:
  TEST_FAIL 1
