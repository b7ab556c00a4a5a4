# Predecode redirects that keep their instruction: a jump before the predicted end, and a taken end closed as
# fall-through

#include "test.h"

#ifndef ROUNDS
#define ROUNDS 40
#endif

#ifndef REPEATS
#define REPEATS 4
#endif

#define VARIANTS 8

  .section .text.init, "ax"
  .option norvc
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  la s0, site_patch
  li s2, ROUNDS
  li a2, 0
  li a4, 0

  # Patch the site with each variant in turn, fence.i, and run it a few times, so the predictor still holds the end
  # of the variant before on the first run
round:
  la s1, variants
  li s3, VARIANTS
variant:
  lw t0, 0(s1)
  sw t0, 0(s0)
  fence.i
  andi a0, s2, 1
  li a1, 1
  li s6, REPEATS
run:
  jal ra, site
  addi s6, s6, -1
  bnez s6, run
  addi s1, s1, 4
  addi s3, s3, -1
  bnez s3, variant
  addi s2, s2, -1
  bnez s2, round

  # Every run passes the site's first instruction
  li t0, ROUNDS * VARIANTS * REPEATS
  bne a2, t0, fail
  TEST_PASS
fail:
  TEST_FAIL 1

  # Each variant jumps or branches over one instruction, so the same word works at the site
  .balign 4
variants:
  nop
  jal zero, . + 8
  beq a0, a1, . + 8
  jal zero, . + 8
  nop
  jal t0, . + 8
  beq a0, a1, . + 8
  jal t0, . + 8

  # The stream from the site ends at its return until a variant ends it earlier
  .balign 64
site:
  addi a2, a2, 1
  addi a3, a3, 1
site_patch:
  nop
  addi a4, a4, 1
  addi a5, a5, 1
  addi a6, a6, 1
  ret
