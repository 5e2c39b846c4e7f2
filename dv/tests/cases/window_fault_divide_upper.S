/* A window access fault in the first group of a split bundle whose second group divides */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  trap_record_install
  li32 x21, LRW_BASE + 0x800
  li32 x13, 7
  li32 x14, 1000

  /* Load of window offset 0xFFC, which no register decodes, with a divide in the upper half */
  opl csrr s0, mcycle
  bundle
.Lwindow:
  lw x10, 0x7fc(x21)
  slot HALF_SLOT + 1
  rem x19, x14, x13
  endb
  opl csrr s1, mcycle
  chk_trap 1, CAUSE_LOAD_ACCESS, .Lwindow, LRW_BASE + 0xffc
  chk x19, 6
  test_pass

  trap_record_handler
