# Indirect jumps through a table and indirect calls

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  la sp, _stack_top
  la s2, jump_table
  la s3, call_table
  li s0, 600
  li s1, 0x2545
  li a0, 0

  # Pick a case from a linear congruential sequence
dispatch:
  li t0, 1103515245
  mul s1, s1, t0
  addi s1, s1, 1234
  srli t1, s1, 16
  andi t1, t1, 7
  slli t2, t1, 3
  add t2, s2, t2
  ld t3, 0(t2)
  jr t3

case0:
  addi a0, a0, 1
  j next
case1:
  addi a0, a0, 3
  xori a0, a0, 5
  j next
case2:
  slli a1, a0, 1
  add a0, a0, a1
  j next
case3:
  addi a0, a0, -7
  c.j next
case4:
  # Indirect call through the function table
  andi t4, s1, 3
  slli t4, t4, 3
  add t4, s3, t4
  ld t5, 0(t4)
  jalr t5
  j next
case5:
  andi t4, s1, 1
  slli t4, t4, 3
  add t4, s3, t4
  ld t5, 0(t4)
  c.jalr t5
  j next
case6:
  la t5, func2
  c.jr t5
case7:
  srli a1, a0, 3
  xor a0, a0, a1
next:
  addi s0, s0, -1
  bnez s0, dispatch
  TEST_PASS

func0:
  addi a0, a0, 11
  ret
func1:
  addi sp, sp, -16
  sd ra, 0(sp)
  call func0
  addi a0, a0, 13
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
func2:
  # Reached by c.jr from case6, so it leaves by a direct jump
  addi a0, a0, 17
  j next
func3:
  c.addi a0, 5
  c.jr ra

  .section .rodata
  .balign 8
jump_table:
  .dword case0, case1, case2, case3, case4, case5, case6, case7
call_table:
  .dword func0, func1, func3, func0
