/* Window loads right behind a window store to SAFE_CLEAR */

#include "safety.inc"

  .data
  .balign 16
cells:
  .word 0x11111111

  .text
  .globl test_main
test_main:
  la32 s0, cells
  safety_base

  /* One correctable load leaves a syndrome and a count */
  op1 lw a1, 0(s0)
  chk a1, 0x11111111
  safety_settle
  safety_nonzero CNT_DTCM_CORR
  safety_chk SAFE_FIRST, SYNDROME_VALID | CAUSE_ECC

  /* The next load must see each clear */
  li32 a2, 2
  op1 sw a2, SAFE_CLEAR(s9)
  safety_chk CNT_DTCM_CORR, 0
  li32 a2, 1
  op1 sw a2, SAFE_CLEAR(s9)
  safety_chk SAFE_FIRST, 0

  /* The same in one bundle, the store in slot 0 and the load in slot 1 */
  op1 lw a1, 0(s0)
  safety_settle
  li32 a2, 1
#if NUM_SLOTS >= 4
  bundle
  sw a2, SAFE_CLEAR(s9)
  lw a1, SAFE_LAST(s9)
  endb
  chk a1, 0
#endif
  test_pass
