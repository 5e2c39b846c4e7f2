/* Coriander-DSP test program layout */

OUTPUT_ARCH(riscv)
ENTRY(_start)

/*
 * The DTCM is sized for the smallest build, so every build can run the
 * program. The ITCM limit is given per slot count with --defsym, because
 * the builds with wider bundles also have larger ITCMs.
 */
MEMORY
{
  ITCM (rx) : ORIGIN = 0x00000000, LENGTH = 1M
  DTCM (rw) : ORIGIN = 0x00100000, LENGTH = 16K
  DEVRAM (rx) : ORIGIN = 0x80000000, LENGTH = 64K
}

SECTIONS
{
  /* Fill alignment gaps in the code with NOP words (the fill is written big-endian) */
  .text : {
    KEEP(*(.text.start))
    *(.text .text.*)
  } > ITCM =0x13000000

  /* Code outside the ITCM, which the testbench device serves to the I-cache */
  .devtext : {
    *(.devtext .devtext.*)
  } > DEVRAM =0x13000000

  .data : {
    . = ALIGN(4);
    *(.rodata .rodata.* .srodata .srodata.*)
    *(.data .data.* .sdata .sdata.*)
    . = ALIGN(4);
  } > DTCM

  .bss (NOLOAD) : {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(4);
    __bss_end = .;
  } > DTCM

  /* Reserve the rest of the DTCM so a user-mode simulator maps it */
  .stack (NOLOAD) : {
    . = ORIGIN(DTCM) + LENGTH(DTCM);
  } > DTCM

  __stack_top = ORIGIN(DTCM) + LENGTH(DTCM);

  PROVIDE(__itcm_bytes = 16K);
  ASSERT(SIZEOF(.text) <= __itcm_bytes, "program does not fit the ITCM")

  /DISCARD/ : { *(.comment) *(.note .note.*) }
}
