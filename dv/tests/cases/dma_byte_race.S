/* Core stores and DMA writes to the same bytes, which may take effect in either order */

#include "bundle.h"

#define ROUNDS 240

  .data
  .balign 16
race_words:
  .space 256

  .text
  .globl test_main
test_main:
  la32 s0, race_words
  li32 s1, ROUNDS
  li32 s2, 0x9e3779b9
  op1 addi s3, x0, 0

  /*
   * DMA writes random lanes of every word here, so each store below may meet a DMA write to
   * the same bytes. The program never loads these words, and the testbench checks them at the
   * end against both orders of each meeting pair.
   */
.Lround:
  op1 add s3, s3, s2
  op1 srli t0, s3, 8
  op1 andi t0, t0, 0xfc
  op1 add t1, s0, t0
  op1 srli t2, s3, 20
  op1 andi t2, t2, 0xfc
  op1 add t3, s0, t2
  op1 sw s3, 0(t1)
  op1 sh s1, 2(t3)
  op1 sb s3, 1(t3)
  op1 sb s1, 0(t1)
  op1 sh s3, 0(t1)
  op1 sb t0, 3(t3)
  op1 addi s1, s1, -1
  opl bne s1, x0, .Lround

  test_pass
