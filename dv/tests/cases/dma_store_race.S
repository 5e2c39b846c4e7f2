/* Core stores and DMA writes that meet in the same words */

#include "bundle.h"

#define ROUNDS 160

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
   * DMA writes the upper halfword of every word here, so the program stores
   * to the lower halves only and neither side may lose the other's bytes.
   */
.Lround:
  bundle
  add s3, s3, s2
  andi t0, s1, 15
  endb
  op1 slli t0, t0, 4
  op1 add t1, s0, t0
  op1 sh s3, 0(t1)
  op1 sb s1, 5(t1)
  op1 srli t2, s3, 16
  op1 sh t2, 8(t1)
  op1 sb s3, 12(t1)

  /* Read the lower halves back */
  op1 lhu t3, 0(t1)
  bundle
  slli t4, s3, 16
  andi s4, s1, 255
  endb
  op1 srli t4, t4, 16
  chkr t3, t4
  op1 lbu t3, 5(t1)
  chkr t3, s4
  op1 lhu t3, 8(t1)
  chkr t3, t2
  op1 addi s1, s1, -1
  opl bne s1, x0, .Lround

  test_pass
