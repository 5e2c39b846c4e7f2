/* RV32I integer operations */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  /* Register-register forms */
  li32 a1, 0x7fffffff
  li32 a2, 1
  op1 add a3, a1, a2
  chk a3, 0x80000000
  li32 a1, -1
  op1 add a3, a1, a2
  chk a3, 0
  li32 a1, 0
  op1 sub a3, a1, a2
  chk a3, 0xffffffff
  li32 a1, 0x80000000
  op1 sub a3, a1, a2
  chk a3, 0x7fffffff

  li32 a1, 1
  li32 a2, 31
  op1 sll a3, a1, a2
  chk a3, 0x80000000
  li32 a2, 33
  op1 sll a3, a1, a2
  chk a3, 2

  li32 a1, -1
  li32 a2, 1
  op1 slt a3, a1, a2
  chk a3, 1
  op1 slt a3, a2, a1
  chk a3, 0
  op1 sltu a3, a1, a2
  chk a3, 0
  op1 sltu a3, a2, a1
  chk a3, 1
  op1 slt a3, a2, a2
  chk a3, 0

  li32 a1, 0xf0f0f0f0
  li32 a2, 0xff00ff00
  op1 xor a3, a1, a2
  chk a3, 0x0ff00ff0
  op1 or a3, a1, a2
  chk a3, 0xfff0fff0
  op1 and a3, a1, a2
  chk a3, 0xf000f000

  li32 a1, 0x80000000
  li32 a2, 31
  op1 srl a3, a1, a2
  chk a3, 1
  op1 sra a3, a1, a2
  chk a3, 0xffffffff
  li32 a2, 36
  op1 srl a3, a1, a2
  chk a3, 0x08000000
  op1 sra a3, a1, a2
  chk a3, 0xf8000000

  /* Immediate forms */
  li32 a1, 0x7fffffff
  op1 addi a3, a1, -2048
  chk a3, 0x7ffff7ff
  op1 addi a3, a1, 1
  chk a3, 0x80000000
  li32 a1, 0
  op1 slti a3, a1, -1
  chk a3, 0
  op1 sltiu a3, a1, -1
  chk a3, 1
  op1 slti a3, a1, 1
  chk a3, 1
  li32 a1, 0x12345678
  op1 xori a3, a1, -1
  chk a3, 0xedcba987
  op1 ori a3, a1, 0x7ff
  chk a3, 0x123457ff
  op1 andi a3, a1, -16
  chk a3, 0x12345670
  op1 andi a3, a1, 0x0ff
  chk a3, 0x78
  op1 slli a3, a1, 4
  chk a3, 0x23456780
  li32 a1, 0x87654321
  op1 srli a3, a1, 8
  chk a3, 0x00876543
  op1 srai a3, a1, 8
  chk a3, 0xff876543
  op1 srai a3, a1, 0
  chk a3, 0x87654321

  /* Upper immediates */
  op1 lui a3, 0xfffff
  chk a3, 0xfffff000
  op1 lui a3, 0
  chk a3, 0
  bundle
auipc_here:
  auipc a3, 0
  endb
  chka a3, auipc_here
  bundle
auipc_next:
  auipc a3, 1
  endb
  chka a3, auipc_next + 0x1000

  /* Writes to x0 are dropped */
  op1 addi x0, x0, 5
  op1 lui x0, 0x12345
  op1 add a3, x0, x0
  chk a3, 0

  /* Parallel slots, and two writers of one register */
  li32 a1, 10
  li32 a2, 20
  bundle
  add s0, a1, a2
  sub s1, a1, a2
#if NUM_SLOTS >= 4
  xor s2, a1, a2
  addi a4, a4, 1
#endif
  endb
  chk s0, 30
  chk s1, -10
#if NUM_SLOTS >= 4
  chk s2, 30
  chk a4, 1
#endif
  bundle
  addi s3, x0, 1
  addi s3, x0, 2
  endb
  chk s3, 2
#if NUM_SLOTS == 8
  bundle
  addi s4, x0, 1
  addi s5, x0, 2
  addi s6, x0, 3
  addi s7, x0, 4
  addi s4, x0, 5
  addi s5, x0, 6
  addi s6, x0, 7
  addi s7, x0, 8
  endb
  chk s4, 5
  chk s5, 6
  chk s6, 7
  chk s7, 8
#endif

  test_pass
