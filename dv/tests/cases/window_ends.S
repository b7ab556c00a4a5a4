# Taken ends on the last parcel of a window, and one-parcel entries there

#include "test.h"

#ifndef ROUNDS
#define ROUNDS 240
#endif

  # A whole window of work that ends in a taken c.j on its last parcel
  .macro WINDOW_CJ start, next
  .balign 32
\start:
  .rept 15
  c.addi a2, 1
  .endr
  c.j \next
  .endm

  # A window whose 32-bit jump fills its last two parcels
  .macro WINDOW_J32 start, next
  .balign 32
\start:
  .rept 14
  c.addi a3, 1
  .endr
  .option push
  .option norvc
  jal zero, \next
  .option pop
  .endm

  # A window entered only at its last parcel, where a c.j makes an entry of one parcel
  .macro WINDOW_LAST last, next
  .balign 32
  .rept 15
  c.nop
  .endr
\last:
  c.j \next
  .endm

  # A 32-bit jump on the last parcel, with its upper half in the next window; it is entered at the window start or
  # at the jump itself
  .macro WINDOW_STRADDLE start, last, next
  .balign 32
\start:
  .rept 15
  c.addi a4, 1
  .endr
\last:
  .option push
  .option norvc
  jal zero, \next
  .option pop
  .endm

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  li a2, 0
  li a3, 0
  li a4, 0
  li s1, ROUNDS
  j ring

  # Leave after the last round, and enter the ring at a last parcel every fourth round, which the predictor misses
  .balign 32
control:
  addi s1, s1, -1
  beqz s1, done
  andi t0, s1, 3
  beqz t0, side_last
  j ring

done:
  li t0, 15 * (3 * ROUNDS - (ROUNDS - 1) / 4)
  bne a2, t0, fail
  TEST_PASS
fail:
  TEST_FAIL 1

  # One round through the ring
  .balign 64
ring:
  WINDOW_CJ w0, w1
  WINDOW_J32 w1, w2_last
  WINDOW_LAST w2_last, w3
  WINDOW_STRADDLE w3, w3_last, w4_last
  WINDOW_LAST w4_last, w5
  WINDOW_CJ w5, w6_last
  WINDOW_LAST w6_last, w7_last
  WINDOW_LAST w7_last, w8_last
  WINDOW_STRADDLE w8, w8_last, w9
  WINDOW_CJ w9, w10
  WINDOW_J32 w10, control
  WINDOW_LAST side_last, w3_last
