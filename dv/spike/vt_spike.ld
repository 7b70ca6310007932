/* Program at the base of Spike memory, probe page and page tables at fixed addresses */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.start) *(.text .text.*) }
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }
  .data : { *(.data .data.* .sdata .sdata.*) }
  .bss : { *(.bss .bss.* .sbss .sbss.* COMMON) }
  .tohost : ALIGN(64) { *(.tohost) }
  ASSERT(. <= 0x800f0000, "program runs into the probe page")

  /* every page table maps these pages at their own addresses */
  . = 0x800f0000;
  .probe : { *(.probe) }
  ASSERT(. <= 0x800f1000, "probe code is larger than one page")
  . = 0x800f1000;
  .probe_user : { *(.probe_user) }
  ASSERT(. <= 0x800f2000, "U-mode probe code is larger than one page")

  /* must match the host base given to the page-table builder */
  . = 0x80100000;
  .tables : { *(.vt_tables) }

  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note .note.*) *(.eh_frame) }
}
