OUTPUT_ARCH(riscv)
ENTRY(_start)

tohost = 0x10000000;
fromhost = 0x10000008;

SECTIONS
{
  . = 0x80000000;
  .text : { *(.text.init) *(.text .text.*) }
  . = ALIGN(0x1000);
  .data : { *(.data .data.* .rodata .rodata.* .sdata .sdata.*) }
  .bss : { *(.bss .bss.* .sbss .sbss.*) }
  . = ALIGN(0x1000);
  _end = .;
}
