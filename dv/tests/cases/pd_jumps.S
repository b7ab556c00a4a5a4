# Unpredicted direct jumps and calls whose targets hit in the cache

#include "test.h"

#define HOP_LINES 64

#ifndef HOP_DELAY
#define HOP_DELAY 300
#endif

  # One line: the hop lies before a fall-through prediction's end, and the
  # return at the end of the line is only used to bring the line in
  .macro HOP_LINE kind
  .balign 64
  addi a0, a0, 1
  xor a1, a1, a0
  .ifc \kind, call
  jal t0, 1f
  .else
  j 1f
  .endif
  .skip 48
  ret
1:
  .endm

  .section .text.init, "ax"
  .option norvc
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  li a0, 0
  li a1, 0

  # Bring every hop line into the cache through its return; the returns train
  # the predictor at other starts than the hops
  la s0, hops
  li s1, HOP_LINES
touch:
  addi t1, s0, 60
  jalr ra, 0(t1)
  addi s0, s0, 64
  addi s1, s1, -1
  bnez s1, touch

  # Spin in a hot loop until the other threads' fills are over, so the hops meet a quiet cache;
  # the copies of this program wait for different times
  li t1, HOP_DELAY
spin:
  .rept 5
  addi a2, a2, 1
  xor a3, a3, a2
  addi a4, a4, 3
  xor a5, a5, a4
  .endr
  addi t1, t1, -1
  bnez t1, spin

  # Take every hop once, each at a start the predictor has never seen
  j hops
hops_done:
  li t1, HOP_LINES
  bne a0, t1, fail
  TEST_PASS
fail:
  TEST_FAIL 1

  .balign 64
hops:
  .rept HOP_LINES / 2
  HOP_LINE jump
  HOP_LINE call
  .endr
  .balign 64
  j hops_done
