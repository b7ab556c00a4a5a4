# Unpredicted jumps found while the fill of the next window is outstanding

#include "test.h"

#ifndef HOP_LINES
#define HOP_LINES 96
#endif

  .section .text.init, "ax"
  .option norvc
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  li a0, 0

  # Bring in every target line through a return in its first window. A stream from there, predicted or not, reaches
  # no further than the second window of that line, so the hop blocks stay out of the cache
  jal s7, touch_all

  # Take every hop once. Each jump is unpredicted and lies in the first window of a predicted fall-through entry, whose
  # two windows miss in different lines, so it is often found while the second one waits for its fill
  j hops + 32
hops_done:
  li t1, HOP_LINES * 2
  bne a0, t1, fail
  TEST_PASS
fail:
  TEST_FAIL 1

  # Call each return once
touch_all:
  .set index, 0
  .rept HOP_LINES
  jal ra, targets + 64 * index + 28
  .set index, index + 1
  .endr
  jr s7

  # Hop block: the restart at the second window runs straight into the next entry, which starts at the second
  # window of the next line, with the jump in it
  .macro HOP_BLOCK
  .balign 128
  .rept 8
  nop
  .endr
  .rept 16
  addi a1, a1, 1
  .endr
  addi a0, a0, 1
  jal zero, targets + 64 * index + 32
  .rept 6
  nop
  .endr
  .endm

  # Target line: the target's window is cached by its return, and the target jumps to the next hop
  .macro TARGET_LINE next
  .balign 64
  .rept 7
  nop
  .endr
  ret
  addi a0, a0, 1
  jal zero, \next
  .rept 6
  nop
  .endr
  .endm

  .balign 128
hops:
  .set index, 0
  .rept HOP_LINES
  HOP_BLOCK
  .set index, index + 1
  .endr

  .balign 64
targets:
  .set index, 0
  .rept HOP_LINES - 1
  TARGET_LINE hops + 128 * (index + 1) + 32
  .set index, index + 1
  .endr
  TARGET_LINE hops_done
