/* Loads held in EX1 behind a load that waits for a drain */

#include "bundle.h"

  .data
  .balign 16
held_words:
  .word 0x11223344
  .word 0
  .word 0x55667788
  .word 0

  .text
  .globl test_main
test_main:
  la32 s0, held_words
  li32 a2, 0xaa

  /*
   * The first load waits in EX2 for the byte store to drain while the next
   * loads of the same word sit in EX1. Each must see the stored byte.
   */
  op1 sb a2, 0(s0)
  op1 lw a3, 0(s0)
  op1 lw a4, 0(s0)
  op1 lw a5, 0(s0)
  chk a3, 0x112233aa
  chk a4, 0x112233aa
  chk a5, 0x112233aa

  /* Halfword store, a waiting word load, then a halfword load of the same word */
  op1 sh a2, 6(s0)
  op1 lw a3, 4(s0)
  op1 lhu a4, 6(s0)
  chk a3, 0x00aa0000
  chk a4, 0xaa

  /* Two byte stores, then back-to-back loads of the word */
  op1 sb a2, 9(s0)
  op1 sb a2, 10(s0)
  op1 lw a3, 8(s0)
  op1 lw a4, 8(s0)
  chk a3, 0x55aaaa88
  chk a4, 0x55aaaa88

  test_pass
