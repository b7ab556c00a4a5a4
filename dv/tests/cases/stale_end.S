# Stale taken end: a return on a window's last parcel rewritten into a straddling 32-bit add

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  la s0, site_window
  la s1, site_line
  li s2, 8
  li a0, 0

  # Put back the one-parcel returns and let the predictor learn them
round:
  lhu t0, short_form
  sh t0, 0(s0)
  sh t0, 0(s1)
  fence.i
  li s3, 24
train:
  jal ra, site_window
  jal ra, site_line
  addi s3, s3, -1
  bnez s3, train

  # Rewrite both into an add across the window end followed by the return
  lhu t0, long_form
  lhu t1, long_form + 2
  lhu t2, long_form + 4
  sh t0, 0(s0)
  sh t1, 2(s0)
  sh t2, 4(s0)
  sh t0, 0(s1)
  sh t1, 2(s1)
  sh t2, 4(s1)
  fence.i
  li s3, 3
run:
  jal ra, site_window
  jal ra, site_line
  addi s3, s3, -1
  bnez s3, run
  addi s2, s2, -1
  bnez s2, round

  # Only the rewritten sites add, two per call pair
  li t0, 8 * 3 * 2
  bne a0, t0, fail
  TEST_PASS
fail:
  TEST_FAIL 1

  # Last parcel of the first window of a line
  .balign 64
  .rept 15
  c.nop
  .endr
site_window:
  c.jr ra
  c.nop
  c.nop

  # Last parcel of a line
  .balign 64
  .rept 31
  c.nop
  .endr
site_line:
  c.jr ra
  c.nop
  c.nop

  .section .rodata
  .balign 4
short_form:
  c.jr ra
long_form:
  .option push
  .option norvc
  addi a0, a0, 1
  .option pop
  c.jr ra
