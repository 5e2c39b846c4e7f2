/* FIFO loads in short loops, one bus read and the next word on every pass */

#include "bundle.h"

#define DEV_FIFO 0x80010000
#define FIFO_FIRST 0x12345678
#define FIFO_STEP 0x9e3779b9
#define BRANCH_PASSES 40
#define LOOP_PASSES 12

  /* FIFO word n into reg, using a2 and a3 */
  .macro fifo_word reg, index
  li32 a2, FIFO_STEP
  li32 a3, \index
  op1 mul a3, a3, a2
  li32 a2, FIFO_FIRST
  op1 add \reg, a3, a2
  .endm

  .text
  .globl test_main
test_main:
  li32 s2, DEV_FIFO

  /* Branch loop of two bundles, the load in the first */
  li32 s4, BRANCH_PASSES
  op1 addi s7, x0, 0
  bundle
.Lbranch_loop:
  lw a5, 0(s2)
  addi s4, s4, -1
  endb
  bundle
  addi s7, s7, 1
  last
  bne s4, x0, .Lbranch_loop
  endb
  chk s7, BRANCH_PASSES
  fifo_word s8, BRANCH_PASSES - 1
  chkr a5, s8

  /* Hardware loop over two bundles, the load in the second */
  li32 a1, LOOP_PASSES
  op1 addi s7, x0, 0
  opl lpsetup 0, a1, 1
  op1 addi s7, s7, 1
  bundle
#if NUM_SLOTS > 2
  slot 1
#endif
  lw a5, 0(s2)
  endb
  chk s7, LOOP_PASSES
  fifo_word s8, BRANCH_PASSES + LOOP_PASSES - 1
  chkr a5, s8

  /* Hardware loop over the load's bundle alone */
  li32 a1, LOOP_PASSES
  op1 addi s7, x0, 0
  opl lpsetup 0, a1, 0
  bundle
  lw a5, 0(s2)
  addi s7, s7, 1
  endb
  chk s7, LOOP_PASSES
  fifo_word s8, BRANCH_PASSES + 2 * LOOP_PASSES - 1
  chkr a5, s8

  /* One pop per pass in all */
  op1 lw a5, 4(s2)
  chk a5, BRANCH_PASSES + 2 * LOOP_PASSES

  test_pass
