# fence.i and sret at page ends, while the fetch past them waits for a walk

#include "test.h"
#include "vm_layout.h"

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, machine_trap
  csrw mtvec, t0
  PMP_OPEN

  # Enter S mode at the loop
  li t0, (SATP_MODE << SATP_MODE_SHIFT) | (7 << SATP_ASID_SHIFT) | PT_MAIN_PPN
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, PRIV_S << MSTATUS_MPP_SHIFT
  csrs mstatus, t0
  la t0, s_start
  li t1, VA_OFFSET
  add t0, t0, t1
  csrw mepc, t0
  mret

  .balign 4
machine_trap:
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  bne t0, t1, fail
  li t0, 20
  bne s2, t0, fail
  TEST_PASS
fail:
  TEST_FAIL 1

  # Each pass empties the ITLB, so the fetch past the page end walks again.
  # The code is position independent, so it runs at its virtual address.
  .section .vm, "ax"
  .option push
  .option norvc
s_start:
  li s2, 0
loop:
  sfence.vma
  j page_a_end
back:
  addi s2, s2, 1
  li t0, 20
  bne s2, t0, loop
  ecall

  .org 0xffc
page_a_end:
  fence.i

  # Page B: return to the loop in S mode by sret at the page end
  la t0, back
  csrw sepc, t0
  li t0, MSTATUS_SPP
  csrs sstatus, t0
  j page_b_end
  .org 0x1ffc
page_b_end:
  sret

  # Page C: reached only by fetches past the sret
  nop
  .option pop
