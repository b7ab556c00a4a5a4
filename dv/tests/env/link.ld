/* Test program layout inside one 1 MB physical region */

OUTPUT_ARCH(riscv)
ENTRY(_start)

REGION_SIZE = 0x100000;

SECTIONS
{
  . = PROG_BASE;
  _image_base = .;

  /* Machine-mode code and data */
  .text.init : { *(.text.init) }
  .text : { *(.text .text.*) }
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  . = ALIGN(64);
  .tohost : { *(.tohost) }
  .data : { *(.data .data.* .sdata .sdata.*) }
  .bss : { *(.bss .bss.* .sbss .sbss.* COMMON) }
  ASSERT(. <= PROG_BASE + 0x20000, "machine-mode image over 128 KB")

  /* Code reached through page tables */
  . = PROG_BASE + 0x20000;
  .vm : { *(.vm .vm.*) }
  ASSERT(. <= PROG_BASE + 0x40000, "virtual-memory code over 128 KB")

  /* Page tables written by the generator */
  . = PROG_BASE + 0x40000;
  .pagetables : { *(.pagetables) }
  ASSERT(. <= PROG_BASE + 0x80000, "page tables over 256 KB")

  /* Scratch and stack, not in the image */
  . = PROG_BASE + 0x80000;
  .scratch (NOLOAD) : { *(.scratch) }
  _stack_top = PROG_BASE + REGION_SIZE;
  _image_end = PROG_BASE + REGION_SIZE;
}
