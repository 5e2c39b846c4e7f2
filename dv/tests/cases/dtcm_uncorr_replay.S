/* An uncorrectable DTCM word replays its load once, then faults on the second read */

#include "bundle.h"

  .data
  .balign 16
cells:
  .word 0x11111111
  .word 0x22222222
  .word 0x33333333

  .text
  .globl test_main
test_main:
  la32 s0, cells
  trap_record_install

  /* The word at 0x00100004 holds two flipped bits */
  op1 addi a3, x0, 0x55
  bundle
.Lload:
  lw a3, 4(s0)
  endb
  chk_trap 1, CAUSE_LOAD_ACCESS, .Lload, 0x00100004
  chk a3, 0x55

  /* The same in a split bundle, with a clean load behind it in slot 1 */
  bundle
.Lload2:
  lw a3, 4(s0)
  lw a4, 8(s0)
#if NUM_SLOTS == 8
  slot HALF_SLOT
  addi a5, x0, 3
#endif
  endb
  chk_trap 2, CAUSE_LOAD_ACCESS, .Lload2, 0x00100004
  chk a3, 0x55
  chk a4, 0x33333333
  test_pass

  trap_record_handler
