/* Divides in both groups of split bundles */

#include "bundle.h"

/* Second multiply slot, which starts the second group of a split bundle in paired builds */
#if NUM_SLOTS == 4
#define DIV_SLOT 1
#else
#define DIV_SLOT HALF_SLOT
#endif

  .text
  .globl test_main
test_main:
  li32 a1, 1000003
  li32 a2, 97
  li32 a4, -77
  li32 a5, 13

  /* One divide in each group of a bundle */
  bundle
  div s0, a1, a2
  slot DIV_SLOT
  rem s1, a1, a2
  endb
  chk s0, 10309
  chk s1, 30

  /* Back-to-back split bundles with divides */
  bundle
  divu s2, a1, a5
  slot DIV_SLOT
  div s3, a4, a5
  endb
  bundle
  rem s4, a4, a5
  slot DIV_SLOT
  remu s5, a1, a2
  endb
  chk s2, 76923
  chk s3, -5
  chk s4, -12
  chk s5, 30

  /* Consumers of both groups' quotients in the next bundle */
  bundle
  div s6, a1, a2
  slot DIV_SLOT
  divu s7, a1, a5
  endb
  bundle
  add s8, s6, s7
  slot DIV_SLOT
  sub s9, s7, s6
  endb
  chk s8, 87232
  chk s9, 66614

  /* A consumer in the next bundle that divides again */
  bundle
  div s6, a1, a2
  slot DIV_SLOT
  neg a3, a1
  endb
  bundle
  div s7, a3, a2
  slot DIV_SLOT
  rem s8, s6, a5
  endb
  chk s7, -10309
  chk s8, 0

#if NUM_SLOTS == 8
  /* Four divides, two in each group */
  bundle
  div s0, a1, a2
  rem s1, a1, a2
  slot 4
  divu s2, a1, a5
  rem s3, a4, a5
  endb
  chk s0, 10309
  chk s1, 30
  chk s2, 76923
  chk s3, -12
#endif

  /* A split divide bundle in a loop between a load and a store */
  la32 s10, scratch
  li32 s11, 4
  li32 s9, 0
.Lloop:
  op1 lw t0, 0(s10)
  bundle
  div t1, a1, s11
  slot DIV_SLOT
  remu t2, a1, s11
  endb
  bundle
  add s9, s9, t1
  slot DIV_SLOT
  add t3, t0, t2
  endb
  op1 add s9, s9, t2
  bundle
  sw s9, 0(s10)
  addi s11, s11, -1
  endb
  opl bne s11, x0, .Lloop
  op1 lw t0, 0(s10)
  chkr t0, s9
  chk s9, 2083343

  test_pass

  .data
  .balign 4
scratch:
  .word 0
