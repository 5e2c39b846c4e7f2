/* Multiply-accumulate chain across the groups of split bundles */

#include "bundle.h"

  .data
  .balign 16
samples:
  .word 3, -7, 11, -13, 17, 19, -23, 29, 31, -37, 41, 43
taps:
  .word 5, 2, -9, 4, -6, 8, 10, -3, 7, 1, -12, 6

  /*
   * Loads sit in the first group and the MAC in slot HALF_SLOT, so every
   * bundle below splits in mandatory mode and each MAC reads the
   * accumulator that the previous bundle's second group wrote.
   */
#if NUM_SLOTS > 2
  .macro fir_step offset, x, h, px, ph
  bundle
  lw \x, \offset(s0)
  lw \h, \offset(s1)
  slot HALF_SLOT
  mac acc0, \px, \ph
  endb
  .endm
#else
  .macro fir_step offset, x, h, px, ph
  bundle
  lw \x, \offset(s0)
  slot HALF_SLOT
  mac acc0, \px, \ph
  endb
  op1 lw \h, \offset(s1)
  .endm
#endif

  .text
  .globl test_main
test_main:
  la32 s0, samples
  la32 s1, taps

  /* Software-pipelined FIR, twelve taps */
  op1 accclr acc0
  bundle
  lw a1, 0(s0)
  endb
  op1 lw a2, 0(s1)
  fir_step 4, a3, a4, a1, a2
  fir_step 8, a1, a2, a3, a4
  fir_step 12, a3, a4, a1, a2
  fir_step 16, a1, a2, a3, a4
  fir_step 20, a3, a4, a1, a2
  fir_step 24, a1, a2, a3, a4
  fir_step 28, a3, a4, a1, a2
  fir_step 32, a1, a2, a3, a4
  fir_step 36, a3, a4, a1, a2
  fir_step 40, a1, a2, a3, a4
  fir_step 44, a3, a4, a1, a2
  bundle
  slot HALF_SLOT
  mac acc0, a3, a4
  endb
  op1 accrdl a5, acc0
  chk a5, -471

  /* Back-to-back split bundles with MACs and no loads */
  li32 a1, 6
  li32 a2, 7
  op1 accclr acc1
  .rept 8
  bundle
  addi a5, a5, 1
  slot HALF_SLOT
  mac acc1, a1, a2
  endb
  .endr
  bundle
  slot HALF_SLOT
  accrdl a6, acc1
  endb
  chk a6, 336

  /* MAC in the first group, then in the second group of the next bundle */
  op1 accclr acc2
  .rept 4
  bundle
  mac acc2, a1, a2
  slot HALF_SLOT
  addi a5, a5, 1
  endb
  bundle
  addi a5, a5, 1
  slot HALF_SLOT
  msu acc2, a1, a1
  endb
  .endr
  op1 accrdl a6, acc2
  chk a6, 24

  /* Loop of split bundles, with the read in the second group */
  op1 addi s2, x0, 5
  op1 accclr acc3
1:
  bundle
  lw a3, 0(s0)
  slot HALF_SLOT
  macs acc3, a1, a2
  endb
  bundle
  addi s2, s2, -1
  endb
  opl bne s2, x0, 1b
  bundle
  addi a5, a5, 1
  slot HALF_SLOT
  accrd a6, acc3, 1
  endb
  chk a6, 105

  test_pass
