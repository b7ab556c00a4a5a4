# Direct jumps and calls executed once each, so the predictor has not seen them

#include "test.h"

  # A jump to the next block and a call of a leaf on the way
  .macro HOP
  addi a0, a0, 100
  jal ra, leaf_\@
  c.addi a1, 1
  j over_\@
  addi a0, a0, -1
leaf_\@:
  xor a2, a0, a1
  ret
over_\@:
  c.j short_\@
  c.nop
short_\@:
  add a3, a0, a2
  .endm

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  li a0, 0
  li a1, 0
  .rept 160
  HOP
  .endr
  li t0, 160
  bne a1, t0, fail

  # Calls to far-away functions, once each
  call far_a
  call far_b
  tail_jump:
  j far_c
back:
  TEST_PASS
fail:
  TEST_FAIL 1

  .balign 4096
far_a:
  addi a0, a0, 1
  ret
  .balign 2048
far_b:
  addi a0, a0, 2
  c.jr ra
  .balign 1024
far_c:
  addi a0, a0, 3
  j back
