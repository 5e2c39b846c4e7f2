/* A divide behind a window access fault of its own group is not waited for */

#include "bundle.h"

#define DTCM_WORDS (DTCM_BASE + 0x100)

/* The divide takes 33 cycles or more, the window waits a few */
#define WAIT_LIMIT 16

  .text
  .globl test_main
test_main:
  trap_record_install
  li32 x1, DTCM_WORDS
  li32 x21, LRW_BASE + 0x800
  li32 x13, 7
  li32 x14, 1000

  /* Time a misaligned load in slot 0 with a divide in slot 1 */
  opl csrr a5, mcycle
  bundle
.Lmisaligned:
  lw x10, 1(x1)
  rem x19, x14, x13
  endb
  opl csrr a6, mcycle
  chk_trap 1, CAUSE_LOAD_MISALIGNED, .Lmisaligned, DTCM_WORDS + 1
  chk x19, 6
  op1 addi x19, x0, 0

  /* Time a window load of offset 0xFFC, which no register decodes, in the same place */
  opl csrr s6, mcycle
  bundle
.Lwindow:
  lw x10, 0x7fc(x21)
  rem x19, x14, x13
  endb
  opl csrr s7, mcycle
  chk_trap 2, CAUSE_LOAD_ACCESS, .Lwindow, LRW_BASE + 0xffc
  chk x19, 6

  /* Compare the two, which differ only by the window waits */
  bundle
  sub a1, a6, a5
  sub a2, s7, s6
  endb
  op1 sub a3, a2, a1
  op1 slti a4, a3, WAIT_LIMIT
  chk a4, 1
  test_pass

  trap_record_handler
