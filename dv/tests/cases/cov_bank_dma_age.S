/* Loads that keep one DTCM bank busy while DMA writes into it wait their turn */

#include "bundle.h"

#define SHARED_DATA 0x00102400
#define PASSES 16

  .text
  .globl test_main
test_main:
  li32 s1, PASSES
  li32 s0, SHARED_DATA
  op1 addi s2, x0, 0

  /* Load every bank-0 word of the shared area four times, one load a bundle, then fold */
.Lpass:
  .rept 4
  .irp offset, 0, 32, 64, 96, 128, 160, 192, 224
  op1 lw a0, \offset(s0)
  .endr
  .endr
  op1 add s2, s2, a0
  op1 addi s1, s1, -1
  opl bne s1, x0, .Lpass

  test_pass
