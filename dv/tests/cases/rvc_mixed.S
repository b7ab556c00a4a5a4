# Every RV64C instruction, mixed with 32-bit code at both parcel alignments

#include "test.h"

  .section .text.init, "ax"
  .globl _start
_start:
  la t0, trap
  csrw mtvec, t0
  FPU_ON
  # Keep the largest sp offsets (504) below the stack top, which is the next program's base
  la sp, _stack_top
  addi sp, sp, -512
  la s0, buffer
  li s1, 40

round:
  # Quadrant 0
  c.addi4spn a0, sp, 16
  c.addi4spn a1, sp, 1020
  c.fld fa0, 8(s0)
  c.lw a2, 4(s0)
  c.ld a3, 16(s0)
  c.fsd fa0, 24(s0)
  c.sw a2, 32(s0)
  c.sd a3, 40(s0)
  c.ld a4, 248(s0)
  c.lw a5, 124(s0)

  # Quadrant 1
  c.nop
  c.addi a2, -32
  c.addi a2, 31
  c.addiw a3, 1
  c.addiw a3, -1
  c.li a4, -32
  c.li a5, 31
  c.addi16sp sp, -512
  c.addi16sp sp, 496
  c.addi16sp sp, 16
  c.lui a4, 1
  c.lui a5, 0xfffe0
  c.lui a5, 0x1f
  c.srli a4, 1
  c.srli a4, 63
  c.srai a5, 3
  c.srai a5, 32
  c.andi a4, -1
  c.andi a5, 31
  c.sub a4, a5
  c.xor a4, a5
  c.or a4, a5
  c.and a4, a5
  c.subw a4, a5
  c.addw a4, a5

  # Quadrant 2
  c.slli a4, 1
  c.slli a4, 63
  c.fldsp fa1, 8(sp)
  c.lwsp a2, 4(sp)
  c.lwsp a2, 252(sp)
  c.ldsp a3, 8(sp)
  c.ldsp a3, 504(sp)
  c.mv a6, a3
  c.add a6, a2
  c.fsdsp fa1, 16(sp)
  c.swsp a2, 20(sp)
  c.sdsp a3, 24(sp)
  c.sdsp a3, 504(sp)

  # 32-bit instructions at odd parcels, then control transfers
  add a7, a6, a5
  c.nop
  xor a7, a7, a4
  addi a7, a7, 100
  mv a5, a7
  c.beqz a5, target_a
  c.bnez a5, target_a
  j fail
  .balign 4
  c.nop
target_a:
  c.j target_b
  j fail
target_b:
  la t1, target_c
  c.jr t1
  j fail
target_c:
  la t1, function
  c.jalr t1
  c.beqz s1, fail
  jal ra, function
  addi s1, s1, -1
  c.bnez s1, round_tail
  j finish
round_tail:
  # Backward compressed jump to the loop head
  c.j round_back
  .balign 4
round_back:
  j round

finish:
  c.ebreak
  li t0, 1
  bne s2, t0, fail
  TEST_PASS
fail:
  TEST_FAIL 1

function:
  addi a7, a7, 3
  c.add a7, a2
  c.jr ra

  # The breakpoint trap resumes after the compressed ebreak
  .balign 4
trap:
  csrr t0, mcause
  li t1, CAUSE_BREAKPOINT
  bne t0, t1, fail
  csrr t0, mepc
  addi t0, t0, 2
  csrw mepc, t0
  addi s2, s2, 1
  mret

  .data
  .balign 8
buffer:
  .fill 64, 8, 0x0123456789abcdef
