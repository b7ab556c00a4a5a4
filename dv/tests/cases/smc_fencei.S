# Self-modifying code made visible by fence.i

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  la sp, _stack_top
  la s0, patch_area
  la s1, variants
  li s2, 0
  li s3, 12

  # Run the patch area, overwrite it with the next variant, fence.i, repeat
round:
  jalr ra, s0
  add s2, s2, a0
  lw t0, 0(s1)
  lw t1, 4(s1)
  lw t2, 8(s1)
  sw t0, 0(s0)
  sw t1, 4(s0)
  sw t2, 8(s0)
  fence.i
  addi s1, s1, 12
  addi s3, s3, -1
  bnez s3, round

  li t0, 5 + 7 + 9 + 7 + 13 + 7 + 17 + 7 + 21 + 7 + 25 + 7 + 29 + 7 + 33 + 7 + 37 + 7 + 41 + 7 + 45 + 7 + 1
  bne s2, t0, fail

  # Patch the instruction right after the fence.i in the same line
  la t0, inline_site
  lw t1, inline_new
  sw t1, 0(t0)
  fence.i
  .balign 4
inline_site:
  .option push
  .option norvc
  addi a0, zero, 1
  .option pop
  li t0, 2
  bne a0, t0, fail

  # Rewrite a whole line of straight code that was run just before
  li s3, 4
  la s4, line_code
line_round:
  jalr ra, s4
  add s2, s2, a0
  lw t1, 0(s4)
  addi t1, t1, 0x100
  sw t1, 0(s4)
  fence.i
  addi s3, s3, -1
  bnez s3, line_round
  TEST_PASS
fail:
  TEST_FAIL 1

  .option push
  .option norvc
  .balign 4
inline_new:
  addi a0, zero, 2

  # The patch area starts as li a0, 1 then ret
  .balign 64
patch_area:
  addi a0, zero, 1
  jalr zero, 0(ra)
  nop

  .balign 64
line_code:
  addi a0, zero, 3
  addi a0, a0, 1
  addi a0, a0, 1
  addi a0, a0, 1
  jalr zero, 0(ra)

  .section .rodata
  .balign 4
variants:
  .irp value, 5, 9, 13, 17, 21, 25, 29, 33, 37, 41, 45, 49
  addi a0, zero, \value
  addi a0, a0, 7
  jalr zero, 0(ra)
  .endr
  .option pop
