/* Bare-metal program layout */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
}

PHDRS
{
  text PT_LOAD FLAGS(5);
  data PT_LOAD FLAGS(6);
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > ram :text

  .rodata : ALIGN(8) {
    *(.rodata .rodata.*)
    *(.srodata .srodata.*)
  } > ram :text

  .tohost : ALIGN(64) {
    *(.tohost)
  } > ram :data

  .data : ALIGN(8) {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > ram

  .bss (NOLOAD) : ALIGN(8) {
    bss_start = .;
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
    . = ALIGN(8);
    bss_end = .;
  } > ram

  .stack (NOLOAD) : ALIGN(16) {
    . += 16K;
    stack_top = .;
  } > ram

  /DISCARD/ : {
    *(.comment)
    *(.note .note.*)
    *(.eh_frame .eh_frame_hdr)
  }
}
