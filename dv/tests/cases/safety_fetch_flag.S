/* A fetch-flag parity upset, withheld, refetched and recorded with its own syndrome cause */

#include "safety.inc"

#define CAUSE_FETCH_FLAG 9

  .text
  .globl test_main
  .globl flag_mark
test_main:
  safety_base
  li32 a2, 5

  /*
   * The testbench inverts the flag parity of the marked bundle the first time it enters D
   * (lui x31, 0x7ec02 in slot 0). Every lane then carries a correctable fetch error.
   */
  bundle
flag_mark:
  lui t6, 0x7ec02
  addi a2, a2, 1
  endb
  op1 addi a5, t6, 0
  chk a2, 6
  chk a5, 0x7ec02000

  /* One replay, no ITCM word corrected, and the syndrome names the flag at the marked bundle */
  safety_settle
  safety_chk CNT_REPLAY, 1
  safety_chk CNT_ITCM_CORR, 0
  op1 lw a1, SAFE_LAST(s9)
  op1 andi a1, a1, 0xf
  chk a1, CAUSE_FETCH_FLAG
  op1 lw a1, SAFE_LAST_PC(s9)
  la32 a3, flag_mark
  check_branch a1, a3
  test_pass
