/* Window loads right behind a split bundle whose first group stores to the window */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  li32 s0, LRW_BASE
  op1 addi s2, x0, 0

  /* CFG_MODE written back with the mode it holds, so no bundle changes its mode */
  op1 lw a3, 0(s0)

  /* Load in the next bundle */
  bundle
  sw a3, 0(s0)
  last
  addi s2, s2, 1
  endb
  op1 lw a4, 0(s0)
  chkr a4, a3

  /* Load two bundles later */
  bundle
  sw a3, 0(s0)
  last
  addi s2, s2, 1
  endb
  op1 addi s3, x0, 1
  op1 lw a4, 0(s0)
  chkr a4, a3

  /* Load behind a split bundle that holds no store */
  bundle
  addi s4, x0, 4
  last
  addi s2, s2, 1
  endb
  op1 lw a5, 0(s0)
  chkr a5, a3
  chk s2, 3
  test_pass
