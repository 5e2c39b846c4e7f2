/* Divides in both halves of split bundles whose loads meet correctable DTCM upsets */

#include "bundle.h"

/* Multiply slot in the second group of a split bundle, or the other multiply slot */
#if NUM_SLOTS == 4
#define MUL_HIGH 1
#else
#define MUL_HIGH HALF_SLOT
#endif

  .data
  .balign 16
cells:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444

  .text
  .globl test_main
test_main:
  la32 s0, cells
  li32 a1, 1000
  li32 a2, 7

  /* A slot-0 load of an upset word withholds the first group, divides in both groups */
  bundle
  lw a3, 0(s0)
#if NUM_SLOTS == 8
  div t0, a1, a2
#endif
  slot MUL_HIGH
  rem t1, a1, a2
#if NUM_SLOTS == 8
  divu t2, a1, a2
#endif
  endb
  chk a3, 0x11111111
#if NUM_SLOTS == 8
  chk t0, 142
#endif
  chk t1, 6
#if NUM_SLOTS == 8
  chk t2, 142
#endif

  /* The same operands in both halves, div and rem, behind a second upset word */
  bundle
  lw a3, 4(s0)
#if NUM_SLOTS == 8
  rem t0, a1, a2
#endif
  slot MUL_HIGH
  div t1, a1, a2
  endb
  chk a3, 0x22222222
#if NUM_SLOTS == 8
  chk t0, 6
#endif
  chk t1, 142

  /* A third upset word under a divide that waits behind a byte store to it */
  li32 a4, 0x5a
  op1 sb a4, 9(s0)
  bundle
  lw a3, 8(s0)
  slot MUL_HIGH
  remu t1, a1, a2
  endb
  chk a3, 0x33335a33
  chk t1, 6
  test_pass
