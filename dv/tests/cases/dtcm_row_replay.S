/* A load that reads the wrong DTCM row once replays and commits the right word */

#include "bundle.h"

  .data
  .balign 16
cells:
  .word 0x01234567, 0x89abcdef, 0, 0

  /* The testbench upsets the row address of the first access to this word */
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

  /* The first access is a load, which reads the next row and must replay */
  op1 lw a1, 0(s0)
  bundle
  lw a2, 0(s1)
  addi a3, x0, 9
  endb
  op1 add a4, a2, a1
  chk a2, 0x5eed1234
  chk a3, 9
  chk a4, 0x5eed1234 + 0x01234567

  /* Later loads of the word and its neighbour read clean */
  op1 lw a2, 0(s1)
  chk a2, 0x5eed1234
  op1 lw a2, 4(s1)
  chk a2, 0x0badcafe
  test_pass
