# Unpredicted jumps at the end of a page whose next page is unmapped

#include "test.h"
#include "vm_layout.h"

#ifndef CASES
#define CASES 60
#endif

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, machine_trap
  csrw mtvec, t0
  PMP_OPEN
  li s1, 0

  # Enter S mode at the loop
  li t0, (SATP_MODE << SATP_MODE_SHIFT) | (7 << SATP_ASID_SHIFT) | PT_MAIN_PPN
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, PRIV_S << MSTATUS_MPP_SHIFT
  csrs mstatus, t0
  la t0, s_loop
  li t1, VA_OFFSET
  add t0, t0, t1
  csrw mepc, t0
  mret

  # Each fault is the straddling jump of case B; resume after it
  .balign 4
machine_trap:
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  beq t0, t1, done
  li t1, CAUSE_FETCH_PAGE_FAULT
  bne t0, t1, fail
  csrr t2, mepc
  li t1, 0x40004ffe
  bne t1, t2, fail
  csrr t2, mtval
  li t1, 0x40005000
  bne t1, t2, fail
  la t1, back_b
  li t2, VA_OFFSET
  add t1, t1, t2
  csrw mepc, t1
  addi s1, s1, 1
  mret
done:
  li t0, CASES
  bne s1, t0, fail
  TEST_PASS
fail:
  TEST_FAIL 1

  .section .vm, "ax"
  .option norvc

  # Page 0, case A: the jump lies in the last window, in an entry whose second window is in unmapped page 1. The
  # restart lands two windows earlier, so the entry with the jump is a predicted one. It lands at one of eight starts,
  # because each start is trained after its first run
  .org 0xfa0
case_a:
  .rept 16
  addi a1, a1, 1
  .endr
  .rept 6
  addi a2, a2, 1
  .endr
  jal zero, back_a
  addi a2, a2, 1

  # Page 2: the loop
  .org 0x2000
s_loop:
  li s2, CASES
loop:
  andi t0, s2, 7
  slli t0, t0, 2
  la t1, case_a
  add t1, t1, t0
  jr t1
back_a:
  j case_b
back_b:
  addi s2, s2, -1
  bnez s2, loop
  ecall

  # Page 4, case B: a 32-bit jump on the last parcel of the page, with its upper half in unmapped page 5
  .org 0x4fa0
case_b:
  .rept 16
  addi a3, a3, 1
  .endr
  .rept 7
  addi a4, a4, 1
  .endr
  .option rvc
  c.nop
  .option norvc
  jal zero, back_a
