/* Stores and loads in one bundle and in close bundles */

#include "bundle.h"

  .data
  .balign 16
words:
  .word 0x01020304
  .word 0x05060708
  .word 0x090a0b0c
  .word 0x0d0e0f10
  .word 0
  .word 0
  .word 0
  .word 0

  .text
  .globl test_main
test_main:
  la32 s0, words
  li32 a1, 0xcafef00d
  li32 a2, 0xaa

  /* Word store and load of the same word */
  bundle
  sw a1, 0(s0)
  lw a3, 0(s0)
  endb
  chk a3, 0xcafef00d

  /* Word store and load of another word */
  bundle
  sw a1, 16(s0)
  lw a3, 4(s0)
  endb
  chk a3, 0x05060708
  op1 lw a3, 16(s0)
  chk a3, 0xcafef00d

  /* Byte store merged into a word load */
  bundle
  sb a2, 5(s0)
  lw a3, 4(s0)
  endb
  chk a3, 0x0506aa08

  /* Byte store and byte loads of the same and other bytes */
  bundle
  sb a2, 8(s0)
  lbu a3, 8(s0)
  endb
  chk a3, 0xaa
  bundle
  sb a2, 10(s0)
  lbu a3, 11(s0)
  endb
  chk a3, 0x09
  bundle
  sb x0, 11(s0)
  lh a3, 10(s0)
  endb
  chk a3, 0x00aa

  /* Halfword store and word load */
  li32 a1, 0x12345678
  bundle
  sh a1, 14(s0)
  lw a3, 12(s0)
  endb
  chk a3, 0x56780f10
  bundle
  sh a1, 12(s0)
  lhu a3, 14(s0)
  endb
  chk a3, 0x5678

  /* Two stores to one word, the higher slot last */
  li32 a1, 0x11111111
  bundle
  sw a1, 20(s0)
  sb a2, 22(s0)
  endb
  op1 lw a3, 20(s0)
  chk a3, 0x11aa1111
  bundle
  sb a2, 24(s0)
  sb x0, 24(s0)
  endb
  op1 lw a3, 24(s0)
  chk a3, 0
  bundle
  sh a2, 24(s0)
  sw a1, 24(s0)
  endb
  op1 lw a3, 24(s0)
  chk a3, 0x11111111
  bundle
  sw a2, 28(s0)
  sw x0, 28(s0)
  endb
  op1 lw a3, 28(s0)
  chk a3, 0

  /* Load before store of one word sees the old value */
  bundle
  lw a3, 20(s0)
  sw x0, 20(s0)
  endb
  chk a3, 0x11aa1111
  op1 lw a3, 20(s0)
  chk a3, 0

  /* Two loads of one word */
  bundle
  lw a3, 0(s0)
  lhu a4, 2(s0)
  endb
  chk a3, 0xcafef00d
  chk a4, 0xcafe

  /* Byte store, then a word load 1 to 5 bundles later */
  .irp distance, 1, 2, 3, 4, 5
  op1 sw x0, 16(s0)
  op1 sb a2, 17(s0)
  .rept \distance - 1
  op1 addi a4, a4, 1
  .endr
  op1 lw a3, 16(s0)
  chk a3, 0x0000aa00
  .endr

  /* Byte store in slot 1, load in slot 0 of the next bundle */
  bundle
  addi a4, x0, 0
  sb a2, 19(s0)
  endb
  bundle
  lw a3, 16(s0)
  addi a4, a4, 1
  endb
  chk a3, 0xaa00aa00

  /* Halfword then byte stores from consecutive bundles */
  op1 sh a1, 16(s0)
  op1 sb x0, 16(s0)
  bundle
  lw a3, 16(s0)
  lbu a4, 17(s0)
  endb
  chk a3, 0xaa001100
  chk a4, 0x11

  test_pass
