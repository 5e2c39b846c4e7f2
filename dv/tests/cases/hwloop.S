/* Hardware loops: one-bundle bodies, small counts, nesting and branches in the body */

#include "bundle.h"

#define CSR_LPSTART0 0x7c4
#define CSR_LPEND0 0x7c6
#define CSR_LPCOUNT0 0x7c8
#define CSR_LPCOUNT1 0x7c9

  /* Run a two-bundle body with a count, adding 1 to s0 and 2 to s1 each pass */
  .macro two_bundle_loop count
  op1 addi s0, x0, 0
  op1 addi s1, x0, 0
  li32 a1, \count
  opl lpsetup 0, a1, 1
  op1 addi s0, s0, 1
  op1 addi s1, s1, 2
  .endm

  .text
  .globl test_main
test_main:
  trap_record_install

  /* A one-bundle body, and the loop CSRs it leaves behind */
  li32 a1, 5
  bundle
  last
.Lsetup_one:
  lpsetup 0, a1, 0
  endb
  bundle
.Lbody_one:
  addi s0, s0, 1
  endb
  chk s0, 5
  opl csrr a2, CSR_LPSTART0
  chka a2, .Lbody_one
  opl csrr a2, CSR_LPEND0
  chka a2, .Lbody_one
  opl csrr a2, CSR_LPCOUNT0
  chk a2, 0

  /* Counts of 0, 1 and 2 */
  two_bundle_loop 0
  chk s0, 1
  chk s1, 2
  two_bundle_loop 1
  chk s0, 1
  chk s1, 2
  two_bundle_loop 2
  chk s0, 2
  chk s1, 4

  /* The count is read in the body as it counts down */
  la32 s3, count_log
  li32 a1, 4
  opl lpsetup 0, a1, 2
  opl csrr a2, CSR_LPCOUNT0
  op1 sw a2, 0(s3)
  op1 addi s3, s3, 4
  la32 s3, count_log
  op1 lw a2, 0(s3)
  chk a2, 4
  op1 lw a2, 12(s3)
  chk a2, 1

  /* Nested loops that end on the same bundle, loop 0 inside loop 1 */
  op1 addi s0, x0, 0
  op1 addi s1, x0, 0
  op1 addi s4, x0, 0
  li32 a1, 3
  li32 a2, 4
  opl lpsetup 1, a1, 2
  opl lpsetup 0, a2, 1
  op1 addi s1, s1, 1
  bundle
  addi s0, s0, 1
  endb
  op1 addi s4, s4, 1
  chk s0, 12
  chk s1, 12
  chk s4, 1
  opl csrr a2, CSR_LPCOUNT1
  chk a2, 0

  /* Nested loops with separate ends */
  op1 addi s0, x0, 0
  op1 addi s1, x0, 0
  li32 a1, 3
  li32 a2, 5
  opl lpsetup 1, a1, 3
  opl lpsetup 0, a2, 0
  op1 addi s0, s0, 1
  op1 addi s1, s1, 1
  chk s0, 15
  chk s1, 3

  /* A data-dependent branch in the body, taken on odd passes, mispredicts often */
  op1 addi s0, x0, 0
  op1 addi s1, x0, 0
  op1 addi s4, x0, 0
  li32 a1, 9
  opl lpsetup 0, a1, 3
  op1 andi a3, s4, 1
  bundle
  addi s4, s4, 1
  last
  bne a3, x0, .Lskip
  endb
  op1 addi s1, s1, 1
.Lskip:
  op1 addi s0, s0, 1
  chk s0, 9
  chk s1, 5

  /* A taken branch in the last bundle leaves the loop */
  op1 addi s0, x0, 0
  li32 a1, 20
  li32 a4, 6
  opl lpsetup 0, a1, 1
  op1 addi s0, s0, 1
  opl beq s0, a4, .Lleft
  op1 addi s0, s0, 100
.Lleft:
  chk s0, 6
  opl csrr a2, CSR_LPCOUNT0
  chk a2, 15
  opl csrw CSR_LPCOUNT0, x0

  /* Every slot of the last bundle busy, so mandatory mode splits it */
  op1 addi s0, x0, 0
  op1 addi s1, x0, 0
  li32 a1, 7
  opl lpsetup 0, a1, 1
  op1 addi a2, x0, 1
  bundle
  addi s0, s0, 1
#if NUM_SLOTS >= 4
  addi s4, x0, 3
  addi a3, x0, 4
#endif
  last
  addi s1, s1, 2
  endb
  chk s0, 7
  chk s1, 14

  chk s11, 0
  test_pass

  trap_record_handler

  .data
  .balign 4
count_log:
  .space 16
