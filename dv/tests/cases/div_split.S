/* Split bundles queued behind a divide that waits in EX2 */

#include "bundle.h"

  .macro busy_bundle
  bundle
  .irp reg, s2, s3, s4, s5, s6, s7, s8, s9
  .if (. - .Lbundle_start) < BUNDLE_BYTES
  addi \reg, \reg, 1
  .endif
  .endr
  endb
  .endm

  .text
  .globl test_main
test_main:
  li32 a1, 1000003
  op1 addi a2, x0, 7

  /* Independent split bundles right behind the divide */
  op1 div a3, a1, a2
  .rept 6
  busy_bundle
  .endr
  chk a3, 142857
  chk s2, 6

  /* The same behind a remainder whose result the next bundle reads */
  op1 rem a4, a1, a2
  bundle
  add a5, a4, x0
  slot NUM_SLOTS - 1
  addi s3, s3, 1
  endb
  .rept 4
  busy_bundle
  .endr
  chk a5, 4
  chk s2, 10

  test_pass
