# sfence.vma by address on a 512 GB Sv48 leaf

#include "test.h"
#include "vm_layout.h"

#define PASSES 8
#define ASID 5
#define BODY_SUM 72
#define SATP_VALUE ((SATP_MODE << SATP_MODE_SHIFT) | (ASID << SATP_ASID_SHIFT) | PT_MAIN_PPN)

# Every address below lies in the leaf, outside the 1 GB piece that holds the code
#define FENCE_OTHER_PIECE (LEAF_VA + 0x40001000)
#define FENCE_FIRST LEAF_VA
#define FENCE_LAST (LEAF_VA + 0x7fffffffff)
#define FENCE_WITH_ASID (LEAF_VA + 0x3f40000800)

# Count a body's instructions in one register, a different one in each region
.macro BODY counter
  .irp value, 1, 2, 3, 4, 5, 6, 7, 8
  addi \counter, \counter, \value
  .option rvc
  c.addi \counter, \value
  .option norvc
  .endr
.endm

# Point the leaf at the other region, fence, and run on at the next PC
.macro STEP pte, address, asid, counter
  sd \pte, 0(s4)
  sfence.vma \address, \asid
  BODY \counter
.endm

# One pass: four fences, the leaf moving to the high region and back twice
.macro PASS counter, loop, marker, end
1:
  STEP s6, s8, zero, \counter
  STEP s5, s9, zero, \counter
  STEP s6, s10, zero, \counter
  STEP s5, s11, s7, \counter
  addi \loop, \loop, -1
  bnez \loop, 1b
  li a0, \marker
  \end
.endm

  .option push
  .option norvc
  .option norelax

  # Code of the leaf on physical 0, run from CODE_VA
  .section .vm, "ax"
  PASS s2, t0, 1, ecall

  # Code of the leaf on physical 1 TB, at the same offsets. Each store and fence is the same in both regions,
  # because either entry may still fetch it, and every other instruction differs.
  .section .high, "ax"
  .globl _high_start
_high_start:
  PASS s3, t1, 2, ebreak

  .option pop

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, machine_trap
  csrw mtvec, t0
  PMP_OPEN

  # Enter S mode at the leaf's code under Sv48
  li t0, SATP_VALUE
  csrw satp, t0
  sfence.vma
  li t0, MSTATUS_MPP_MASK
  csrc mstatus, t0
  li t0, PRIV_S << MSTATUS_MPP_SHIFT
  csrs mstatus, t0
  li t0, CODE_VA
  csrw mepc, t0

  # Load the leaf entry's address and values, and the fence operands
  li s4, LEAF_PTE_VA
  li s5, LEAF_LOW
  li s6, LEAF_HIGH
  li s7, ASID
  li s8, FENCE_OTHER_PIECE
  li s9, FENCE_FIRST
  li s10, FENCE_LAST
  li s11, FENCE_WITH_ASID
  li s2, 0
  li s3, 0
  li t0, PASSES
  li a0, 0
  mret

  # The ecall after the last pass ends the program
  .balign 4
machine_trap:
  csrr t0, mcause
  li t1, CAUSE_ECALL_S
  bne t0, t1, fail
  li t1, 1
  bne a0, t1, fail

  # Check that each region ran two bodies per pass
  li t1, PASSES * 2 * BODY_SUM
  bne s2, t1, fail
  bne s3, t1, fail
  TEST_PASS
fail:
  TEST_FAIL 1
