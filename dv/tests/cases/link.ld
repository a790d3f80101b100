OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.init) *(.text .text.*) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  . = ALIGN(0x1000);
  .data : { *(.data .data.* .sdata .sdata.* .rodata .rodata.*) }
  .bss (NOLOAD) : { *(.bss .bss.* .sbss .sbss.*) }

  /* code reached through 2 MiB and 4 KiB mappings */
  . = 0x80200000;
  .far2m : { *(.far2m) }
  . = 0x80300000;
  .far4k : { *(.far4k) }
  _end = .;

  /* the last page below 2^40, for fetches that run into the end of the physical address space */
  . = 0xfffffff000;
  .top : { *(.top) }
}
