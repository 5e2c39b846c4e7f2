/* Older results reaching groups held behind a divide */

#include "bundle.h"

/* Second multiply slot, which starts the second group of a split bundle in paired builds */
#if NUM_SLOTS == 4
#define DIV_SLOT 1
#else
#define DIV_SLOT HALF_SLOT
#endif

  /* A divide bundle that splits in mandatory mode of the paired builds */
  .macro divide_q
  bundle
  div s0, a3, a1
  slot DIV_SLOT
  addi s1, x0, 1
  endb
  .endm

  .text
  .globl test_main
test_main:
  li32 a1, 3
  li32 a2, 5
  li32 a3, 7
  li32 a4, 11
  la32 s10, words

  /* Accumulator: mac, divide, mac into the same accumulator */
  op1 accclr acc0
  op1 mac acc0, a1, a2
  divide_q
  op1 mac acc0, a3, a4
  op1 accrdl s2, acc0
  chk s2, 92
  chk s0, 2

  /* The same with both macs in a second group */
  op1 accclr acc0
  bundle
  addi s3, x0, 2
  slot DIV_SLOT
  mac acc0, a2, a2
  endb
  divide_q
  bundle
  addi s3, x0, 3
  slot DIV_SLOT
  mac acc0, a4, a4
  endb
  op1 accrdl s2, acc0
  chk s2, 146

  /* A mac in the divide bundle itself, after a writer of its accumulator */
  op1 accclr acc1
  op1 mac acc1, a2, a4
  bundle
  div s0, a4, a1
  mac acc1, a3, a3
  endb
  op1 mac acc1, a1, a1
  op1 accrdl s2, acc1
  chk s2, 113
  chk s0, 3

  /* GPR: an ALU result and a multiply two bundles ahead of the reader */
  li32 s3, 40
  op1 addi s3, s3, 100
  divide_q
  op1 add s4, s3, a1
  chk s4, 143
  op1 mul s5, a3, a4
  divide_q
  op1 add s6, s5, a1
  chk s6, 80

  /* Load: a load two bundles ahead of the reader */
  op1 lw s7, 0(s10)
  divide_q
  op1 add s8, s7, a1
  chk s8, 0x1237

  /* Load in the divide bundle, forwarded from an older store */
  op1 sw a4, 4(s10)
  bundle
  lw t0, 4(s10)
  div s0, a4, a1
#if NUM_SLOTS == 8
  slot DIV_SLOT
  addi s1, x0, 2
#endif
  endb
  chk t0, 11
  chk s0, 3

  /* Load in the divide bundle over a byte store that must drain first */
  op1 sb a2, 5(s10)
  bundle
  lw t1, 4(s10)
  div s0, a3, a2
#if NUM_SLOTS == 8
  slot DIV_SLOT
  addi s1, x0, 3
#endif
  endb
  chk t1, 0x050b
  chk s0, 1

  test_pass

  .data
  .balign 4
words:
  .word 0x1234, 0
