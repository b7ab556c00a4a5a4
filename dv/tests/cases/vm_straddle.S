# Instructions straddling into unmapped and non-executable pages

#include "test.h"
#include "vm_layout.h"

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, machine_trap
  csrw mtvec, t0
  PMP_OPEN
  la s0, expected
  li s1, 0

  # Enter S mode at the first case
  li t0, (SATP_MODE << SATP_MODE_SHIFT) | (5 << SATP_ASID_SHIFT) | PT_MAIN_PPN
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, PRIV_S << MSTATUS_MPP_SHIFT
  csrs mstatus, t0
  la t0, case_unmapped
  li t1, VA_OFFSET
  add t0, t0, t1
  csrw mepc, t0
  mret

  # Check each fetch fault against the table, then resume at the next case
  .balign 4
machine_trap:
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  beq t0, t1, done
  li t1, CAUSE_FETCH_PAGE_FAULT
  bne t0, t1, fail
  ld t1, 0(s0)
  csrr t2, mepc
  bne t1, t2, fail
  ld t1, 8(s0)
  csrr t2, mtval
  bne t1, t2, fail
  ld t1, 16(s0)
  li t2, VA_OFFSET
  add t1, t1, t2
  csrw mepc, t1
  addi s0, s0, 24
  addi s1, s1, 1
  mret
done:
  li t0, 3
  bne s1, t0, fail
  TEST_PASS
fail:
  TEST_FAIL 1

  .section .rodata
  .balign 8
expected:
  .dword 0x40000ffe, 0x40001000, case_no_execute
  .dword 0x40002ffe, 0x40003000, case_compressed_end
  .dword 0x40005000, 0x40005000, case_split_pages

  .section .vm, "ax"

  # Immediates above 31 keep these instructions 32 bits wide

  # Page 0: a 32-bit instruction whose upper half lies in unmapped page 1
case_unmapped:
  li a0, 10
1:
  addi a0, a0, -1
  bnez a0, 1b
  j page0_end
  .org 0xff0
page0_end:
  addi a1, a1, 101
  addi a1, a1, 102
  addi a1, a1, 103
  c.nop
  addi a1, a1, 104

  # Page 2: upper half in page 3, which is readable but not executable
  .org 0x2000
case_no_execute:
  li a0, 4
1:
  addi a0, a0, -1
  bnez a0, 1b
  j page2_end
  .org 0x2ff0
page2_end:
  addi a1, a1, 101
  addi a1, a1, 102
  addi a1, a1, 103
  c.nop
  addi a1, a1, 104

  # Page 4: ends on a compressed instruction, page 5 unmapped
  .org 0x4000
case_compressed_end:
  j page4_end
  .org 0x4ff0
page4_end:
  addi a1, a1, 101
  addi a1, a1, 102
  addi a1, a1, 103
  c.nop
  c.addi a1, 5

  # Pages 6 and 7: straddle across two physical pages that are not adjacent
  .org 0x6000
case_split_pages:
  j page6_end
  .org 0x6ff0
page6_end:
  addi a1, a1, 101
  addi a1, a1, 102
  addi a1, a1, 103
  c.nop
  # addi a1, a1, 0x123 split over the page boundary
  .half 0x8593
  .org 0x8000
  .half 0x1235
  addi a1, a1, 107
  ecall
