/* Code outside the ITCM rewritten by device stores, then FENCE.I */

#include "bundle.h"

/* addi a0, x0, 1 and addi a0, x0, 2 */
#define SET_ONE 0x00100513
#define SET_TWO 0x00200513

  .text
  .globl test_main
test_main:
  la32 s0, ext_patch

  /* Run the old code, so its line is in the cache */
  op1 addi a0, x0, 0
  opl jalr ra, 0(s0)
  chk a0, 1

  /* Rewrite the first word, make the cache drop it, and run the new code */
  li32 s1, SET_TWO
  op1 sw s1, 0(s0)
  opl fence
  opl fence_i
  opl jalr ra, 0(s0)
  chk a0, 2

  /* Put the old word back and run it once more */
  li32 s1, SET_ONE
  op1 sw s1, 0(s0)
  opl fence
  opl fence_i
  opl jalr ra, 0(s0)
  chk a0, 1

  test_pass

  .section .devtext, "ax"
  .balign 64
ext_patch:
  op1 addi a0, x0, 1
  opl ret
