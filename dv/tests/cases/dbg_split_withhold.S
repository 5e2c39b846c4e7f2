/* Halts, steps and breakpoints next to a split bundle whose first group is withheld */

#include "bundle.h"

#define ITERATIONS 900

  .text
  .globl test_main
  .globl dbg_mark
  .globl dbg_after
test_main:
  trap_record_install
  li32 a4, ITERATIONS

  /*
   * The testbench upsets the marked group on every third pass. Slot 0 carries the mark and
   * slot HALF_SLOT stays empty, so pair 0 is checked in every mode, and the other slots make
   * mandatory mode split the bundle.
   */
  bundle
dbg_mark:
  lui t1, 0x7ec01
#if NUM_SLOTS >= 4
  addi s0, s0, 1
  slot HALF_SLOT + 1
  addi s1, s1, 2
#endif
#if NUM_SLOTS >= 8
  last
  addi s2, s2, 3
#endif
  endb
  bundle
dbg_after:
  add s4, s4, t1
  last
  addi a4, a4, -1
  endb
  opl bne a4, x0, dbg_mark

#if NUM_SLOTS >= 4
  chk s0, ITERATIONS
  chk s1, 2 * ITERATIONS
#endif
#if NUM_SLOTS >= 8
  chk s2, 3 * ITERATIONS
#endif
  chk s11, 0
  test_pass

  trap_record_handler
