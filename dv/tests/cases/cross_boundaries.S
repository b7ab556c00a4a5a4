# Streams across windows, lines and pages, with straddling 32-bit instructions

#include "test.h"

  # Ten bytes: a 32-bit, a 16-bit and a 32-bit instruction
  .macro BLOCK
  addi a0, a0, 100
  c.addi a1, 1
  xor a2, a0, a1
  .endm

  # Sequential code reaches each .org exactly, so any gap would run as an
  # illegal instruction and fail the test
  .section .text.init, "ax"
  .option norelax
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  li s0, 30
  li a0, 0
  li a1, 0
loop:
  j window_end_target

  # Target on the last parcel of a window, then a straddle over a line end
  .org 0x5e
window_end_target:
  addi a3, a0, 200
  BLOCK
  BLOCK
  c.nop
  c.nop
  c.nop
  c.nop
  .org 0x7e
  addi a4, a3, 300
  BLOCK
  j line_end_target

  # Target on the last parcel of a line
  .org 0xfe
line_end_target:
  addi a3, a3, 400
  BLOCK
  j page_end_target

  # Target on the last parcel of a page, then a long stream in the next page
  .org 0xffe
page_end_target:
  addi a5, a3, 500
  .rept 24
  BLOCK
  .endr
  c.add a0, a5
  j sequential_page

  # A 32-bit instruction straddles the next page boundary on a sequential path
  .org 0x1f00
sequential_page:
  .rept 25
  BLOCK
  .endr
  c.nop
  c.nop
  addi a6, a0, 600
  .rept 8
  BLOCK
  .endr
  addi s0, s0, -1
  beqz s0, done
  j loop

done:
  TEST_PASS
fail:
  TEST_FAIL 1
