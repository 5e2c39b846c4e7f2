/* An uncorrectable DTCM word in slot 0 keeps a FIFO load in slot 1 off the bus */

#include "bundle.h"

#define DEV_FIFO 0x80010000

  .data
  .balign 16
cells:
  .word 0x11111111
  .word 0x22222222

  .text
  .globl test_main
test_main:
  trap_record_install
  la32 s0, cells
  li32 s2, DEV_FIFO

  /*
   * The word at 0x00100004 holds two flipped bits. The load of slot 0 replays and
   * then faults, and the FIFO load of slot 1 must not pop before the handler
   * returns to it.
   */
  op1 addi a3, x0, 0x55
  bundle
.Lsite:
  lw a3, 4(s0)
  lw a4, 0(s2)
  endb
  chk_trap 1, CAUSE_LOAD_ACCESS, .Lsite, 0x00100004
  chk a3, 0x55
  chk a4, 0x12345678

  /* One pop so far, and the next word follows */
  op1 lw a5, 4(s2)
  chk a5, 1
  op1 lw a4, 0(s2)
  chk a4, 0xb06bd031
  test_pass

  trap_record_handler
