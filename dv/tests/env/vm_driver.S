# Machine-mode driver and paged code shared by the virtual-memory tests

#include "test.h"

  # Each run: satp, entry VA, privilege, satp for s_switch, expected marker
  .equ RUN_SATP, 0
  .equ RUN_ENTRY, 8
  .equ RUN_PRIV, 16
  .equ RUN_SWITCH, 24
  .equ RUN_MARKER, 32
  .equ RUN_BYTES, 40

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, machine_trap
  csrw mtvec, t0
  PMP_OPEN
  la s0, runs

  # Start the next run, or finish after the last
next_run:
  ld t0, RUN_SATP(s0)
  beqz t0, finished
  csrw satp, t0
  sfence.vma
  ld t0, RUN_ENTRY(s0)
  csrw mepc, t0
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  ld t0, RUN_PRIV(s0)
  slli t0, t0, MSTATUS_MPP_SHIFT
  csrs mstatus, t0
  ld a1, RUN_SWITCH(s0)
  srli a2, a1, SATP_ASID_SHIFT
  li t0, 0xffff
  and a2, a2, t0
  ld a3, RUN_ENTRY(s0)
  li a0, 0
  mret

  # Every run ends with an ecall that reports its marker
  .balign 4
machine_trap:
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  beq t0, t1, check_marker
  li t1, CAUSE_ECALL_U
  bne t0, t1, fail
check_marker:
  ld t1, RUN_MARKER(s0)
  bne a0, t1, fail
  addi s0, s0, RUN_BYTES
  j next_run

finished:
  TEST_PASS
fail:
  TEST_FAIL 1

  # Page A: the supervisor code, reached at several virtual addresses
  .section .vm, "ax"
page_a:
s_entry:
  li t0, 12
1:
  addi a4, a4, 3
  xor a5, a4, t0
  c.add a4, a5
  andi a4, a4, 0x7ff
  addi t0, t0, -1
  bnez t0, 1b
  jal ra, s_function
  jal ra, s_function
  j page_a_end
s_function:
  addi a6, a6, 100
  c.add a6, a4
  ret

  # Switch to another address space from supervisor mode
  .org 0x800
s_switch:
  csrw satp, a1
  sfence.vma zero, a2
  sfence.vma a3, zero
  j s_entry

  # addi a5, a5, 0x123 straddles into whichever page follows page A
  .org 0xff0
page_a_end:
  addi a5, a5, 101
  addi a5, a5, 102
  addi a5, a5, 103
  c.nop
  .half 0x8793

  # Physical successor of page A, reached through superpages
  .org 0x1000
  .half 0x1237
  li a0, 3
  ecall

  # Successor pages B1 and B2
  .org 0x2000
  .half 0x1237
  li a0, 1
  ecall
  .org 0x3000
  .half 0x1237
  addi a5, a5, 200
  li a0, 2
  ecall

  # User page
  .org 0x4000
u_entry:
  li t0, 20
1:
  addi a4, a4, 5
  jal ra, u_function
  addi t0, t0, -1
  bnez t0, 1b
  li a0, 5
  ecall
u_function:
  xor a6, a6, a4
  c.jr ra
