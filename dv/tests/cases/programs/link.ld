/* =============================================================================
 * link.ld
 * Bare-metal memory layout for the test programs
 * ========================================================================== */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  RAM (rwx) : ORIGIN = 0x80000000, LENGTH = 16M
}

PHDRS
{
  text PT_LOAD FLAGS(5);
  data PT_LOAD FLAGS(6);
}

STACK_SIZE = 0x10000;

SECTIONS
{
  /* ------------------------------------------------------------------------ */
  /* Code and constants                                                       */
  /* ------------------------------------------------------------------------ */
  .text : {
    __image_start = .;
    KEEP(*(.text.init))
    *(.text .text.*)
  } > RAM :text

  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > RAM :text

  /* ------------------------------------------------------------------------ */
  /* Initialized data                                                         */
  /* ------------------------------------------------------------------------ */
  .data : ALIGN(16) {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > RAM :data

  /* The host polls tohost, so it sits alone in its own aligned block. */
  .tohost : ALIGN(64) {
    KEEP(*(.tohost))
  } > RAM :data

  /* ------------------------------------------------------------------------ */
  /* Zeroed data and stack                                                    */
  /* ------------------------------------------------------------------------ */
  .bss (NOLOAD) : ALIGN(16) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > RAM :data

  .stack (NOLOAD) : ALIGN(16) {
    . += STACK_SIZE;
    __stack_top = .;
  } > RAM :data

  /DISCARD/ : {
    *(.comment)
    *(.note .note.*)
    *(.eh_frame .eh_frame_hdr)
  }
}
