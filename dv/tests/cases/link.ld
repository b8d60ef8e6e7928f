OUTPUT_ARCH(riscv)
ENTRY(_start)

/* testbench exit registers, polled by name */
tohost = 0x10000000;
fromhost = 0x10000008;

MEMORY
{
  main (rwx) : ORIGIN = 0x80000000, LENGTH = 256M
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > main

  .rodata : ALIGN(16) {
    *(.rodata .rodata.*)
    *(.srodata .srodata.*)
  } > main

  .data : ALIGN(64) {
    *(.data .data.*)
    . = ALIGN(8);
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
    . = ALIGN(8);
  } > main

  .bss (NOLOAD) : ALIGN(8) {
    __bss_start = .;
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > main

  /* left uncleared by crt0, so large buffers cost no start-up time */
  .noinit (NOLOAD) : ALIGN(4096) {
    *(.noinit .noinit.*)
  } > main

  .stack (NOLOAD) : ALIGN(16) {
    . += 0x4000;
    __stack_top = .;
  } > main

  _end = .;
}
