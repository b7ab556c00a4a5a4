# Environment calls from M and U mode into a machine-mode handler

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, handler
  csrw mtvec, t0
  PMP_OPEN
  li s0, 0
  li s1, 50

  # An ecall in the middle of a stream and one at a branch target
machine_loop:
  addi a0, a0, 100
  ecall
  addi a1, a1, 100
  andi t0, s1, 1
  beqz t0, even
  addi a2, a2, 1
even:
  ecall
  c.addi s1, -1
  bnez s1, machine_loop

  # The same from user mode, entered by mret with MPP = U
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  la t0, user_code
  csrw mepc, t0
  mret

user_done:
  li t0, 125
  bne s0, t0, fail
  TEST_PASS
fail:
  TEST_FAIL 1

user_code:
  li s1, 25
1:
  ecall
  addi a3, a3, 100
  c.addi s1, -1
  bnez s1, 1b
  # Ask the handler to finish
  li a7, 1
  ecall

  # Count calls, return after the ecall or leave user mode on request
  .balign 64
handler:
  csrr t0, mcause
  li t1, CAUSE_ECALL_M
  beq t0, t1, count
  li t1, CAUSE_ECALL_U
  bne t0, t1, fail
  bnez a7, to_machine
count:
  addi s0, s0, 1
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  mret
to_machine:
  li t0, MSTATUS_MPP_MASK
  csrs mstatus, t0
  la t0, user_done
  csrw mepc, t0
  mret
