# Trained 128-parcel streams patched so that their last parcel starts a 32-bit instruction

#include "test.h"

#ifndef BLOCKS
#define BLOCKS 8
#endif

#define PASSES 3
#define BLOCK_BYTES 384

  # A straight run of 80 32-bit instructions. Retirement joins its fall-through
  # entries into one trained stream of exactly 128 parcels from the block start.
  .macro BLOCK_FALL
  .rept 80
  addi a0, a0, 1
  .endr
  ret
  .balign 128
  .endm

  # The same with a jump on parcels 127 and 128, trained as a 128-parcel stream
  # ending in the jump; the patch leaves the return as its target
  .macro BLOCK_JUMP
  .rept 63
  addi a0, a0, 1
  .endr
  j 1f
  addi a0, a0, 1
1:
  ret
  .balign 128
  .endm

  .section .text.init, "ax"
  .option norvc
  .globl _start
_start:
  la t0, fail
  csrw mtvec, t0
  li a0, 0
  li a5, 0
  la t0, patch
  lw s6, 0(t0)
  lw s7, 4(t0)
  la s0, blocks
  li s1, BLOCKS

  # Train each block, then rewrite parcels 126 to 129 as c.nop, a 32-bit addi
  # and c.nop, so the 32-bit instruction starts on the stream's 128th parcel
next_block:
  li s3, PASSES + 1
pass:
  li t0, 1
  bne s3, t0, run
  sw s6, 252(s0)
  sw s7, 256(s0)
  fence.i
run:
  jalr ra, 0(s0)
  addi s3, s3, -1
  bnez s3, pass
  addi s0, s0, BLOCK_BYTES
  addi s1, s1, -1
  bnez s1, next_block

  # A pass adds 80 or 63 to a0, a patched one 78 or 63, and a5 counts the patched ones
  li t0, BLOCKS / 2 * (80 * PASSES + 78 + 63 * (PASSES + 1))
  bne a0, t0, fail
  li t0, BLOCKS
  bne a5, t0, fail
  TEST_PASS
fail:
  TEST_FAIL 1

  .balign 128
blocks:
  .rept BLOCKS / 2
  BLOCK_FALL
  BLOCK_JUMP
  .endr

  .section .rodata
  .balign 4
  # c.nop, addi a5, a5, 1 and c.nop over the two words at block offsets 252 and 256
patch:
  .4byte 0x87930001
  .4byte 0x00010017
