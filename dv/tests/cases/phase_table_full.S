/* Sixty-four phase entries with overlaps, on the 8-slot builds */

#include "bundle.h"

#if NUM_SLOTS != 8
#error "phase_table_full lays out 8-slot bundles"
#endif

  /* Four bundles, 0x80 bytes */
  .macro half_work acc, step
  bundle
  addi \acc, \acc, \step
  slot HALF_SLOT
  xori t0, s9, \step
  endb
  op1 add t1, t0, \acc
  bundle
  xor t2, t1, s9
  last
  add t3, \acc, t0
  endb
  bundle
  add s10, s10, t2
  slot HALF_SLOT
  add s11, s11, t3
  endb
  .endm

  .text
  .globl test_main
test_main:
  bundle
  addi s0, x0, 0
  addi s9, x0, 0x71
  endb
  bundle
  addi s10, x0, 0
  addi s11, x0, 0
  endb
  opl j halves

  /*
   * Sixteen halves of 0x80 bytes from 0x2000, then 0x2800 to 0x2900 held
   * by the last entry alone, then the default mode.
   */
  .balignl 0x1000, NOP_WORD
halves:
  .set .Lstep, 1
  .rept 16
  half_work s0, .Lstep
  .set .Lstep, .Lstep + 1
  .endr
  half_work s0, 17
  .balignl 0x100, NOP_WORD
  half_work s0, 18

  chk s0, 171
  test_pass
