/* ============================================================================
   link.ld : memory layout of the trace programs
   ============================================================================ */

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.start) *(.text .text.*) }

  . = ALIGN(0x1000);
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) }

  . = ALIGN(0x1000);
  .data : { *(.data .data.* .sdata .sdata.*) }

  . = ALIGN(0x1000);
  .bss : { *(.bss .bss.* .sbss .sbss.* COMMON) }

  /* Stack of its own page, so that stack lines never share data lines */
  . = ALIGN(0x1000);
  .stack (NOLOAD) : { . += 0x2000; stack_top = .; }

  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
}
