/* A window store in a split bundle, then another split bundle and a serializing read of mcycle */

#include "bundle.h"

#define DTCM_WORDS (DTCM_BASE + 0x100)

  .data
  .balign 16
cells:
  .space 512

  .text
  .globl test_main
test_main:
  li32 x1, DTCM_WORDS
  li32 x3, LRW_BASE + 0x800
  li32 x5, 0x00000033
  li32 x8, 0x0000f00f
  li32 x11, 0x7fffffff
  li32 x12, 0x00000005
  li32 x13, 0x00004000
  li32 x14, 0x00002000
  li32 x15, -3
  li32 x20, 0x00000004
  li32 x22, 0x00ff0000
  li32 x23, 0x00000100
  li32 x24, 0x00000077
  bundle
  mov x36, x13
  mov x47, x14
  mov x50, x15
  mov x63, x22
  endb
  opl csrr x25, mcycle

  /* IRQ_PRIO7 written from the first group, with no source enabled */
  bundle
  lw x16, -36(x1)
  lhu x17, 16(x1)
  slot 3
  sadd x52, x36, x63
  slot 5
  add x6, x8, x13
  slot 7
  addi x19, x5, 1
  endb
  bundle
  mulq15 x55, x14, x13
  slot 2
  or x24, x23, x8
  cls x16, x22
  endb
  bundle
  sw x23, 0x03c(x3)
  sll x21, x12, x0
  sabs x5, x55
  or x6, x22, x13
  slot 5
  slt x7, x15, x17
  slot 7
  dmaxu x53, x12, x12
  endb
  bundle
  slot 1
  mulhu x23, x16, x0
  mov x5, x47
  add x19, x0, x24
  sltu x7, x11, x13
  ssll x63, x52, x20
  auipc x21, 5
  sneg x9, x50
  endb
  opl csrr x26, mcycle

  op1 lw a3, 0x03c(x3)
  chk a3, 0x100
  chk x19, 0xf10f
  chk x9, 3
  test_pass
