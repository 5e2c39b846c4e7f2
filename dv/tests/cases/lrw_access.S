/* Core loads and stores through the local register window */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  la32 s0, LRW_BASE

  /* Read the checking mode and write the same value back */
  op1 lw a3, 0(s0)
  op1 sw a3, 0(s0)
  op1 lw a4, 0(s0)
  chkr a4, a3

  /* A store in slot 0 and a load of the same register in slot 1 */
  bundle
  sw a3, 0(s0)
  lw a5, 0(s0)
  endb
  chkr a5, a3

  /* Two window loads in one bundle */
  bundle
  lw a6, 0(s0)
  lw a7, 0(s0)
  endb
  chkr a6, a3
  chkr a7, a3

  test_pass
