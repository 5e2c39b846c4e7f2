/* Rule-1 traps on one slot after another, each return entering the bundle one slot later */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  trap_record_install
  li32 x20, 100
  opl csrr a4, minstret

  /* Every addi but the last reads the x20 of a later slot */
  bundle
.Lchain_site:
illegal_chain:
  .rept LAST_SLOT
  addi x20, x20, 1
  .endr
  last
  csrr x8, minstret
  endb
  chk s11, LAST_SLOT - 1
  chk t3, CAUSE_ILLEGAL
  chka t4, .Lchain_site + 4 * (LAST_SLOT - 2)
  chk x20, 101
  op1 sltu a5, a4, x8
  chk a5, 1
  test_pass

  trap_record_handler
