/* A window store in a split bundle of any width, then another split bundle and a serializing read */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  li32 x3, LRW_BASE + 0x800
  li32 x12, 0x00000005
  li32 x13, 0x00004000
  li32 x23, 0x00000100
  opl csrr x25, mcycle

  /* IRQ_PRIO7 written from the first group, with no source enabled */
  bundle
  sw x23, 0x03c(x3)
  slot LAST_SLOT
  or x6, x12, x13
  endb
  bundle
  sll x21, x12, x12
  slot LAST_SLOT
  addi x7, x13, 1
  endb
  opl csrr x26, mcycle

  op1 lw a3, 0x03c(x3)
  chk a3, 0x100
  chk x6, 0x4005
  chk x7, 0x4001
  chk x21, 0xa0
  test_pass
