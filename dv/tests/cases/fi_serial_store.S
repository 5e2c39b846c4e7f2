/* Split bundles with a byte store in the first group and a CSR read in the second */

#include "bundle.h"

  .data
  .balign 16
bytes:
  .word 0, 0, 0, 0

  .text
  .globl test_main
test_main:
  la32 s0, bytes
  op1 addi s1, x0, 6
  opl csrrw x0, mscratch, s1

  /*
   * In mandatory mode every pass splits. A replay of the second group
   * serializes behind the byte store that the first group has committed.
   */
1:
  bundle
  sb s1, 0(s0)
  addi s2, s2, 1
  slot HALF_SLOT
  addi s3, s3, 2
  last
  csrrs s4, mscratch, x0
  endb
  op1 addi s1, s1, -1
  opl bne s1, x0, 1b

  chk s2, 6
  chk s3, 12
  chk s4, 6
  op1 lbu a0, 0(s0)
  chk a0, 1

  test_pass
