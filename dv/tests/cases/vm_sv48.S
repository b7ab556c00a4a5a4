# Supervisor and user code under Sv48

#include "vm_layout.h"
#include "vm_driver.S"

#define SATP_ASID3 ((SATP_MODE << SATP_MODE_SHIFT) | (3 << SATP_ASID_SHIFT) | PT_ASID3_PPN)
#define SATP_ASID4 ((SATP_MODE << SATP_MODE_SHIFT) | (4 << SATP_ASID_SHIFT) | PT_ASID4_PPN)

  .section .rodata
  .balign 8
runs:
  .dword SATP_ASID3, 0x700000000000, PRIV_S, 0, 1
  .dword SATP_ASID3, GIGA_PAGE_A, PRIV_S, 0, 3
  .dword SATP_ASID3, TERA_PAGE_A, PRIV_S, 0, 3
  .dword SATP_ASID3, MEGA_PAGE_A, PRIV_S, 0, 3
  .dword SATP_ASID3, 0x10000000, PRIV_U, 0, 5
  .dword SATP_ASID3, 0x700000000800, PRIV_S, SATP_ASID4, 2
  .dword SATP_ASID4, 0x700000000000, PRIV_S, 0, 2
  .dword 0, 0, 0, 0, 0
