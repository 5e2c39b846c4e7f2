/* Hardware loops: loop writes in the last bundle of a running body */

#include "bundle.h"

#define CSR_LPSTART0 0x7c4
#define CSR_LPEND0 0x7c6
#define CSR_LPCOUNT0 0x7c8

  .text
  .globl test_main
test_main:
  trap_record_install

  /*
   * Write lpcount0 in the last bundle. Each pass writes a3, which the first bundle lowers
   * from 4, and the bundle then counts the written value down. Three passes leave 0.
   */
  op1 addi s0, x0, 0
  op1 addi a3, x0, 4
  li32 a1, 100
  opl lpsetup 0, a1, 1
  op1 addi a3, a3, -1
  bundle
  addi s0, s0, 1
  last
  csrw CSR_LPCOUNT0, a3
  endb
  chk s0, 3
  opl csrr a2, CSR_LPCOUNT0
  chk a2, 0

  /* Write a count of 1, which runs the body once */
  op1 addi s0, x0, 0
  op1 addi a3, x0, 1
  li32 a1, 5
  opl lpsetup 0, a1, 0
  bundle
  addi s0, s0, 1
  last
  csrw CSR_LPCOUNT0, a3
  endb
  chk s0, 1
  opl csrr a2, CSR_LPCOUNT0
  chk a2, 0

  /* Move lpend0 away, so the bundle is not counted and falls through */
  op1 addi s0, x0, 0
  li32 a1, 5
  opl lpsetup 0, a1, 1
  op1 addi s1, s1, 1
  bundle
  addi s0, s0, 1
  last
  csrw CSR_LPEND0, x0
  endb
  chk s0, 1
  opl csrr a2, CSR_LPCOUNT0
  chk a2, 5
  opl csrw CSR_LPCOUNT0, x0

  /* Move lpstart0 onto the last bundle, so the first bundle runs once */
  op1 addi s0, x0, 0
  op1 addi s1, x0, 0
  la32 a4, .Lstart_last
  li32 a1, 3
  opl lpsetup 0, a1, 1
  op1 addi s1, s1, 1
  bundle
.Lstart_last:
  addi s0, s0, 1
  last
  csrw CSR_LPSTART0, a4
  endb
  chk s0, 3
  chk s1, 1
  opl csrr a2, CSR_LPSTART0
  chka a2, .Lstart_last

  /*
   * An LPSETUP of the running loop in its last bundle. The new body is the next bundle, so
   * the old one is left uncounted and the new one runs twice.
   */
  op1 addi s0, x0, 0
  op1 addi s1, x0, 0
  op1 addi a2, x0, 2
  li32 a1, 3
  opl lpsetup 0, a1, 0
  bundle
.Lold_body:
  addi s0, s0, 1
  last
  lpsetup 0, a2, 0
  endb
  bundle
.Lnew_body:
  addi s1, s1, 1
  endb
  chk s0, 1
  chk s1, 2
  opl csrr a2, CSR_LPSTART0
  chka a2, .Lnew_body
  opl csrr a2, CSR_LPEND0
  chka a2, .Lnew_body
  opl csrr a2, CSR_LPCOUNT0
  chk a2, 0

  chk s11, 0
  test_pass

  trap_record_handler
