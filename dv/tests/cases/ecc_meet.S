/* Loads, stores and fetches that meet words planted with a correctable error by ecc_meet.flip */

#include "bundle.h"

  .data
  .balign 16
cells:
  .word 0x11111111
  .word 0x22222222
  .word 0x33333333
  .word 0x44444444
  .word 0x55555555
  .word 0x66666666
  .word 0x77777777
  .word 0x88888888

  .text
  .globl test_main
test_main:
  la32 s0, cells
  li32 a1, 0x0badcafe
  bundle
  addi a2, x0, 0xaa
  addi x1, x0, 5
  endb
  opl j .Lcode

  /*
   * Fetch of a bundle at 0x1000, where the alignment puts it after test_main at 0x0800. The
   * upset in slot 0 turns the data bits of addi x1, x0, 0 into the NOP word, and slot 1 has
   * an upset in its check bits.
   */
  .balignl 2048, NOP_WORD
.Lcode:
  bundle
  addi x1, x0, 0
  addi s3, x0, 0x456
  endb
  chk x1, 0
  chk s3, 0x456

  /* Load of a word with an upset, then a store to it */
  op1 lw a3, 0(s0)
  chk a3, 0x11111111
  op1 sw a1, 0(s0)
  op1 lw a3, 0(s0)
  chk a3, 0x0badcafe

  /* Whole-word store over an upset, then a load that forwards */
  op1 sw a1, 4(s0)
  op1 lw a3, 4(s0)
  chk a3, 0x0badcafe

  /* Byte store over an upset in a check bit, then a load that waits for its drain */
  op1 sb a2, 8(s0)
  op1 lw a3, 8(s0)
  chk a3, 0x333333aa

  /* Halfword store over an upset with no load behind it */
  op1 sh a2, 12(s0)
  op1 addi a4, x0, 1
  op1 addi a4, a4, 1
  op1 addi a4, a4, 1
  op1 addi a4, a4, 1
  op1 lw a3, 12(s0)
  chk a3, 0x444400aa

  /* Load of an upset word, then a byte store to it 1 to 3 bundles later */
  op1 lw a3, 16(s0)
  op1 sb a2, 16(s0)
  op1 lw a3, 16(s0)
  chk a3, 0x555555aa
  op1 lw a3, 20(s0)
  op1 addi a4, x0, 0
  op1 sb a2, 21(s0)
  op1 lw a3, 20(s0)
  chk a3, 0x6666aa66
  op1 lw a3, 24(s0)
  op1 addi a4, x0, 0
  op1 addi a4, x0, 0
  op1 sb a2, 26(s0)
  op1 lw a3, 24(s0)
  chk a3, 0x77aa7777

  /* Upset word that only a load reaches, twice */
  op1 lw a3, 28(s0)
  op1 lw a4, 28(s0)
  chk a3, 0x88888888
  chk a4, 0x88888888

  test_pass
