/* Replays inside hardware-loop bodies, at the loop end and before it */

#include "bundle.h"

#define PASSES 40
#define OUTER 5
#define INNER 7

  .text
  .globl test_main
test_main:
  trap_record_install

  /* The marked bundle ends a two-bundle body, so every third pass replays the loop end */
  li32 a1, PASSES
  opl lpsetup 0, a1, 1
  op1 addi s0, s0, 1
  bundle
  lui t1, 0x7ec01
#if NUM_SLOTS >= 4
  addi s1, s1, 2
  slot HALF_SLOT + 1
  addi s2, s2, 3
#endif
  endb
  chk s0, PASSES

  /* The marked bundle opens the inner body of two nested loops that end together */
  op1 addi s0, x0, 0
  li32 a1, OUTER
  opl lpsetup 1, a1, 3
  li32 a2, INNER
  opl lpsetup 0, a2, 1
  bundle
  lui t1, 0x7ec01
#if NUM_SLOTS >= 4
  addi s1, s1, 2
#endif
  endb
  op1 addi s0, s0, 1
  chk s0, OUTER * INNER
  chk s11, 0
  test_pass

  trap_record_handler
