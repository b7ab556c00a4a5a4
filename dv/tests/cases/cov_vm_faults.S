# Fetch faults from the walk and from the permission check at each page size

#include "test.h"
#include "vm_layout.h"

#define CAUSE_FETCH_ACCESS 1
#define SATP_MAIN ((SATP_MODE << SATP_MODE_SHIFT) | (5 << SATP_ASID_SHIFT) | PT_MAIN_PPN)
#define VM_JUMP 0x40000000
#define VM_ECALL 0x40000004

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, machine_trap
  csrw mtvec, t0
  PMP_OPEN
  la s0, cases
  j next_case

  # Check the trap of each case against the table
  .balign 4
machine_trap:
  csrr t0, mepc
  ld t1, 16(s0)
  bne t0, t1, fail
  csrr t0, mcause
  ld t1, 24(s0)
  bne t0, t1, fail
  addi s0, s0, 32

  # Enter S mode in the executable page, which first commits an instruction
  # there and then reaches the case's address. The commit log needs the
  # privilege of that first instruction.
next_case:
  la t0, cases_end
  beq s0, t0, finish
  li t0, SATP_MAIN
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, PRIV_S << MSTATUS_MPP_SHIFT
  csrs mstatus, t0
  ld t0, 0(s0)
  csrw mepc, t0
  ld a0, 8(s0)
  mret

  # Fence one page of one address space, then leave
finish:
  csrw satp, zero
  li a2, 5
  li a3, 0x40000000
  sfence.vma a3, a2
  TEST_PASS
fail:
  TEST_FAIL 1

  .section .rodata
  .balign 8
# Entry, a0, then the expected mepc and mcause
cases:
  .dword VM_JUMP, VM_ECALL, VM_ECALL, CAUSE_ECALL_S
  .dword VM_JUMP, 0x40001000, 0x40001000, CAUSE_FETCH_PAGE_FAULT
  .dword VM_JUMP, 0x40200000, 0x40200000, CAUSE_FETCH_PAGE_FAULT
  .dword VM_JUMP, 0x80000000, 0x80000000, CAUSE_FETCH_PAGE_FAULT
  .dword VM_JUMP, 0x40002000, 0x40002000, CAUSE_FETCH_PAGE_FAULT
  .dword VM_JUMP, 0x40400000, 0x40400000, CAUSE_FETCH_PAGE_FAULT
  .dword VM_JUMP, 0xc0000000, 0xc0000000, CAUSE_FETCH_PAGE_FAULT
  .dword VM_JUMP, 0x40600000, 0x40600000, CAUSE_FETCH_ACCESS
  .dword VM_JUMP, 0x100000000, 0x100000000, CAUSE_FETCH_ACCESS
  .dword VM_JUMP, 0x8000000000, 0x8000000000, CAUSE_FETCH_ACCESS
cases_end:

  .section .vm, "ax"
  .option push
  .option norvc
vm_jump:
  jr a0
vm_ecall:
  ecall
  .option pop
