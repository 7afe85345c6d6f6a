/* Bare-metal layout for the Spike trace programs */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > ram

  .tohost ALIGN(64) : {
    *(.tohost)
  } > ram

  .rodata ALIGN(64) : {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > ram

  .data ALIGN(64) : {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > ram

  .bss ALIGN(64) (NOLOAD) : {
    *(.sbss .sbss.* .bss .bss.* COMMON)
  } > ram

  .stack ALIGN(64) (NOLOAD) : {
    . += 16K;
    __stack_top = .;
  } > ram

  /DISCARD/ : {
    *(.comment .note .note.* .eh_frame)
  }
}
