/* ============================================================================
 * wd_link.ld  Memory map for the test programs
 * ============================================================================ */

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

  .rodata : ALIGN(64) {
    *(.rodata .rodata.*)
    *(.srodata .srodata.*)
  } > ram

  .data : ALIGN(64) {
    *(.data .data.*)
  } > ram

  .sdata : ALIGN(64) {
    __global_pointer$ = . + 0x400;
    *(.sdata .sdata.*)
  } > ram

  .tdata : ALIGN(64) {
    __tls_base = .;
    *(.tdata .tdata.*)
  } > ram

  .bss (NOLOAD) : ALIGN(64) {
    __bss_start = .;
    *(.tbss .tbss.*)
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > ram

  .tohost : ALIGN(4096) {
    *(.tohost)
  } > ram

  .stack (NOLOAD) : ALIGN(4096) {
    . += DEFINED(__stack_size) ? __stack_size : 16K;
    __stack_top = .;
  } > ram
}
