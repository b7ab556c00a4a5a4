# Start-up code for C programs

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  la sp, _stack_top
  la t0, unexpected_trap
  csrw mtvec, t0
  FPU_ON
  call main
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
1:
  j 1b

  .balign 4
unexpected_trap:
  TEST_FAIL 0x7f
