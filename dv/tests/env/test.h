/* Test program macros */

#ifndef TEST_H
#define TEST_H

#define MSTATUS_MPP_SHIFT 11
#define MSTATUS_MPP_MASK (3 << MSTATUS_MPP_SHIFT)
#define MSTATUS_SPP (1 << 8)
#define MSTATUS_FS_INITIAL (1 << 13)
#define PRIV_U 0
#define PRIV_S 1
#define PRIV_M 3
#define CAUSE_ILLEGAL 2
#define CAUSE_BREAKPOINT 3
#define CAUSE_ECALL_U 8
#define CAUSE_ECALL_S 9
#define CAUSE_ECALL_M 11
#define CAUSE_FETCH_PAGE_FAULT 12
#define SATP_MODE_SHIFT 60
#define SATP_ASID_SHIFT 44

#ifdef __ASSEMBLER__

/* Write the pass code to tohost and spin */
.macro TEST_PASS
  la t6, tohost
  li t5, 1
  sd t5, 0(t6)
1:
  j 1b
.endm

/* Write a failure code to tohost and spin */
.macro TEST_FAIL code
  la t6, tohost
  li t5, (\code << 1) | 1
  sd t5, 0(t6)
1:
  j 1b
.endm

/* Open all memory to S and U mode through PMP entry 0 */
.macro PMP_OPEN
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
.endm

/* Enable the FPU for the compressed FP loads and stores */
.macro FPU_ON
  li t0, MSTATUS_FS_INITIAL
  csrs mstatus, t0
.endm

#endif
#endif
