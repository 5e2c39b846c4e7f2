/* A wrong-row DTCM read in slot 0 replays, and the FIFO load of slot 1 pops once */

#include "bundle.h"

#define DEV_FIFO 0x80010000

  .data
  .balign 16
cells:
  .word 0x01234567, 0, 0, 0

  /* The testbench upsets the row address of the first load of this word */
  .balign 4096
  .globl upset_word
upset_word:
  .word 0x5eed1234
  .word 0x0badcafe

  /* Keep every other word of the program out of the upset word's row in all banks */
  .balign 32

  .text
  .globl test_main
test_main:
  la32 s0, cells
  la32 s1, upset_word
  li32 s2, DEV_FIFO

  /*
   * The group is withheld for the uncorrectable word, so the FIFO load must stay off the
   * bus until the replay, which reads both words once.
   */
  bundle
  lw a2, 0(s1)
  lw a4, 0(s2)
  endb
  chk a2, 0x5eed1234
  chk a4, 0x12345678
  op1 lw a5, 4(s2)
  chk a5, 1
  test_pass
