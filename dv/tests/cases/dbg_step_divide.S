/* Steps, breakpoints and halts over divide bundles */

#include "bundle.h"

#define PASSES 60

/* Sums over the passes */
#define QUOTIENT7_SUM 8595956
#define REMAINDER7_SUM 178
#define QUOTIENT3_SUM 20057270
#define REMAINDER3_SUM 60

/*
 * Upper divide slot. It starts the second group of a split bundle on the paired builds, and
 * on the small build, whose slot HALF_SLOT has no divider, it is slot 1.
 */
#if NUM_SLOTS == 4
#define DIV_HIGH 1
#else
#define DIV_HIGH HALF_SLOT
#endif

  .text
  .globl test_main
  .globl step_first
  .globl step_upper
  .globl step_both
test_main:
  trap_record_install
  li32 a1, 1000003
  li32 a2, 7
  li32 a3, 3
  li32 a4, PASSES

  /* The debug sidecar names the divide bundles */
  bundle
step_first:
  divu s0, a1, a2
  slot DIV_HIGH
  addi s7, s7, 1
  endb
  bundle
step_upper:
  add s3, s3, s0
  slot DIV_HIGH
  remu s1, a1, a3
  endb
  bundle
step_both:
  divu s9, a1, a3
  slot DIV_HIGH
  rem tp, a1, a2
  endb
  bundle
  add s4, s4, s9
  slot DIV_HIGH
  add a6, a6, tp
  endb
  bundle
  addi a1, a1, 97
  slot DIV_HIGH
  add t2, t2, s1
  endb
  op1 addi a4, a4, -1
  opl bne a4, x0, step_first

  chk s7, PASSES
  chk s3, QUOTIENT7_SUM
  chk t2, REMAINDER3_SUM
  chk s4, QUOTIENT3_SUM
  chk a6, REMAINDER7_SUM
  chk s11, 0
  test_pass

  trap_record_handler
