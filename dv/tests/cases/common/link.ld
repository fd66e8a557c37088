/* Linker script of the test programs: one RAM region at 0x80000000 (1 MiB), as simulated by
 * Spike with -m0x80000000:0x100000. Addresses outside it raise access faults. */
OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  RAM (rwx) : ORIGIN = 0x80000000, LENGTH = 1M
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > RAM
  .rodata : ALIGN(64) {
    *(.rodata .rodata.*)
  } > RAM
  /* HTIF mailbox of the simulator: a write of (code << 1) | 1 to tohost ends the run. */
  .tohost : ALIGN(4096) {
    *(.tohost)
  } > RAM
  .data : ALIGN(64) {
    *(.data .data.*)
    *(.sdata .sdata.*)
  } > RAM
  .bss (NOLOAD) : ALIGN(64) {
    __bss_start = .;
    *(.bss .bss.*)
    *(.sbss .sbss.*)
    *(COMMON)
    . = ALIGN(64);
    __bss_end = .;
  } > RAM
  /* Large result areas that the start-up code does not clear: memory outside the loaded
   * image reads as zero in the simulator and in the testbench memory. */
  .noinit (NOLOAD) : ALIGN(4096) {
    *(.noinit .noinit.*)
  } > RAM
  __stack_top = ORIGIN(RAM) + LENGTH(RAM) - 0x1000;
}
