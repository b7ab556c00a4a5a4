# Supervisor and user code under Sv39

#include "vm_layout.h"
#include "vm_driver.S"

#define SATP_ASID1 ((SATP_MODE << SATP_MODE_SHIFT) | (1 << SATP_ASID_SHIFT) | PT_ASID1_PPN)
#define SATP_ASID2 ((SATP_MODE << SATP_MODE_SHIFT) | (2 << SATP_ASID_SHIFT) | PT_ASID2_PPN)

  .section .rodata
  .balign 8
runs:
  .dword SATP_ASID1, 0x40000000, PRIV_S, 0, 1
  .dword SATP_ASID2, 0x40000000, PRIV_S, 0, 2
  .dword SATP_ASID2, 0x60000000, PRIV_S, 0, 1
  .dword SATP_ASID1, MEGA_PAGE_A, PRIV_S, 0, 3
  .dword SATP_ASID1, 0xffffffffc0000000, PRIV_S, 0, 2
  .dword SATP_ASID1, 0x40000800, PRIV_S, SATP_ASID2, 2
  .dword SATP_ASID1, 0x50000000, PRIV_U, 0, 5
  .dword SATP_ASID2, 0x40000000, PRIV_S, 0, 2
  .dword 0, 0, 0, 0, 0
