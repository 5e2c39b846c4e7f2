/* Branches into the middle of a bundle in another region */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  bundle
  addi s0, x0, 0
  addi s1, x0, 0
  endb
  bundle
  addi s2, x0, 0
  addi s3, x0, 0
  endb
  opl j region_off

  /* Off from 0x2000, mandatory from 0x2200, opportunistic from 0x2400 */
  .balignl 0x1000, NOP_WORD
region_off:
  op1 addi s3, s3, 1
  opl j into_mand

  .balignl 0x200, NOP_WORD
  op1 addi x0, x0, 0
  /* Slot 0 is skipped, the rest of the bundle runs mandatory */
  bundle
  addi s0, s0, 100
into_mand:
  addi s1, s1, 1
#if NUM_SLOTS > 2
  slot HALF_SLOT
  addi s2, s2, 2
#endif
  endb
  op1 addi s3, s3, 1
  opl j into_opp

  .balignl 0x200, NOP_WORD
  /* Entered at the last slot, which holds the branch back */
  bundle
  addi s0, s0, 100
  last
into_opp:
  j back_in_mand
  endb

  .balignl 0x200, NOP_WORD
back_in_mand_pad:
  op1 addi x0, x0, 0
back_in_mand:
  op1 addi s3, s3, 1
  chk s0, 0
  chk s1, 1
#if NUM_SLOTS > 2
  chk s2, 2
#endif
  chk s3, 3
  test_pass
