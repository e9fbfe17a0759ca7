OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text.init : { *(.text.init) }

  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }

  . = ALIGN(0x1000);
  .text : { *(.text .text.*) }

  . = ALIGN(0x1000);
  .data : { *(.data .data.* .sdata .sdata.* .rodata .rodata.* .srodata .srodata.*) }

  . = ALIGN(0x1000);
  .bss (NOLOAD) : { *(.sbss .sbss.* .bss .bss.* COMMON) }

  . = ALIGN(0x1000);
  _end = .;
}
