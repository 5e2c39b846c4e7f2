/* Hardware loops: LPSETUP and loop CSR writes in the last bundle of a running body */

#include "bundle.h"

#define CSR_LPSTART0 0x7c4
#define CSR_LPEND0 0x7c6
#define CSR_LPCOUNT0 0x7c8
#define CSR_LPCOUNT1 0x7c9

  .text
  .globl test_main
test_main:
  trap_record_install

  /* A count written in the last bundle is counted down before the loop goes back */
  op1 addi s0, x0, 0
  li32 a1, 10
  li32 a6, 4
  opl lpsetup 0, a1, 2
  op1 addi s0, s0, 1
  op1 sub a4, a6, s0
  opl csrw CSR_LPCOUNT0, a4
  chk s0, 3
  opl csrr a2, CSR_LPCOUNT0
  chk a2, 0

  /* The same with the count write beside other work in its bundle */
  op1 addi s0, x0, 0
  op1 addi s1, x0, 0
  li32 a1, 10
  li32 a4, 4
  opl lpsetup 0, a1, 1
  bundle
  addi s0, s0, 1
  addi a4, a4, -1
  endb
  bundle
  addi s1, s1, 1
  last
  csrw CSR_LPCOUNT0, a4
  endb
  chk s0, 3
  chk s1, 3
  opl csrr a2, CSR_LPCOUNT0
  chk a2, 0

  /* An LPSETUP of the same loop in the last bundle starts the new body at once */
  op1 addi s0, x0, 0
  op1 addi s1, x0, 0
  li32 a1, 3
  li32 a2, 4
  opl lpsetup 0, a1, 1
  op1 addi s0, s0, 1
  opl lpsetup 0, a2, 0
  op1 addi s1, s1, 1
  chk s0, 1
  chk s1, 4
  opl csrr a2, CSR_LPCOUNT0
  chk a2, 0

  /* Moving the end away in the last bundle leaves the loop without counting */
  op1 addi s0, x0, 0
  li32 a1, 5
  opl lpsetup 0, a1, 1
  op1 addi s0, s0, 1
  opl csrw CSR_LPEND0, x0
  chk s0, 1
  opl csrr a2, CSR_LPCOUNT0
  chk a2, 5
  opl csrw CSR_LPCOUNT0, x0

  /* A new start written in the last bundle is where the loop goes back to */
  op1 addi s0, x0, 0
  op1 addi s1, x0, 0
  li32 a1, 3
  la32 a3, .Lnew_start
  opl lpsetup 0, a1, 1
  op1 addi s0, s0, 1
  bundle
.Lnew_start:
  addi s1, s1, 1
  last
  csrw CSR_LPSTART0, a3
  endb
  chk s0, 1
  chk s1, 3
  opl csrr a2, CSR_LPCOUNT0
  chk a2, 0

  /* A count of 1 written in the last bundle ends the loop after this pass */
  op1 addi s0, x0, 0
  li32 a1, 8
  li32 a4, 1
  opl lpsetup 0, a1, 1
  op1 addi s0, s0, 1
  opl csrw CSR_LPCOUNT0, a4
  chk s0, 1
  opl csrr a2, CSR_LPCOUNT0
  chk a2, 0

  chk s11, 0
  test_pass

  trap_record_handler
