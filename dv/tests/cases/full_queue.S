# Loops of one-entry turns whose exits run onto jumps the predictor has not seen

#include "test.h"

#ifndef EXITS
#define EXITS 48
#endif

#ifndef TURNS
#define TURNS 300
#endif

  # The turns keep the queue full. The exit's restart entry starts at an unseen
  # jump, and so does each hop after it, so every redirect of the chain lands on
  # an entry that a redirect opened. The return at the end of each line is only
  # used to bring the line in.
  .macro EXIT_LINES
  .balign 64
  li t1, TURNS
1:
  addi a0, a0, 1
  addi t1, t1, -1
  bnez t1, 1b
  j 2f
  .skip 40
  ret
  .balign 64
2:
  j 3f
  .skip 56
  ret
  .balign 64
3:
  j 4f
  .skip 56
  ret
4:
  .endm

  .section .text.init, "ax"
  .option norvc
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  li a0, 0

  # Bring every line into the cache through its return
  la s0, exits
  li s1, EXITS * 3
touch:
  addi t1, s0, 60
  jalr ra, 0(t1)
  addi s0, s0, 64
  addi s1, s1, -1
  bnez s1, touch
  j exits

exits_done:
  li t1, EXITS * TURNS
  bne a0, t1, fail
  TEST_PASS
fail:
  TEST_FAIL 1

  .balign 64
exits:
  .rept EXITS
  EXIT_LINES
  .endr
  j exits_done
