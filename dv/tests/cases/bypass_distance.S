/* Result forwarding and interlocks at distances 1 to 5 */

#include "bundle.h"

  .data
  .balign 16
values:
  .word 101, 202, 303, 404, 505
  .word 0
pointers:
  .word values + 4
scratch:
  .space 16

  /* Fill distance-1 bundles that touch none of the registers under test */
  .macro spacer distance
  .rept \distance - 1
  op1 addi a4, a4, 1
  .endr
  .endm

  .text
  .globl test_main
test_main:
  la32 s0, values
  la32 s1, scratch
  la32 s2, pointers

  /* ALU result into ALU operands, branch compare and store data */
  .irp distance, 1, 2, 3, 4, 5
  op1 addi a1, x0, 10 * \distance
  spacer \distance
  bundle
  add a3, a1, x0
  sub a5, x0, a1
  endb
  chk a3, 10 * \distance
  chk a5, -10 * \distance
  op1 addi t6, x0, 10 * \distance + 1
  op1 addi a1, x0, 10 * \distance + 1
  spacer \distance
  opl beq a1, t6, 1f
  opl j test_fail_local
1:
  op1 addi a1, x0, 10 * \distance + 2
  spacer \distance
  op1 sw a1, 0(s1)
  op1 lw a3, 0(s1)
  chk a3, 10 * \distance + 2
  .endr

  /* ALU result as a load address */
  .irp distance, 1, 2, 3, 4, 5
  op1 addi a1, s0, 4 * (\distance - 1)
  spacer \distance
  op1 lw a3, 0(a1)
  chk a3, 101 * \distance
  .endr

  /* Load result into ALU operands and branch compare */
  .irp distance, 1, 2, 3, 4, 5
  op1 lw a1, 4 * (\distance - 1)(s0)
  spacer \distance
  bundle
  add a3, x0, a1
  sub a5, a1, x0
  endb
  chk a3, 101 * \distance
  chk a5, 101 * \distance
  op1 addi t6, x0, 101 * \distance
  op1 lw a1, 4 * (\distance - 1)(s0)
  spacer \distance
  opl beq a1, t6, 1f
  opl j test_fail_local
1:
  .endr

  /* Load result as store data and as a load address */
  .irp distance, 1, 2, 3, 4, 5
  op1 lw a1, 4 * (\distance - 1)(s0)
  spacer \distance
  op1 sw a1, 4(s1)
  op1 lw a3, 4(s1)
  chk a3, 101 * \distance
  op1 lw a1, 0(s2)
  spacer \distance
  op1 lw a3, 0(a1)
  chk a3, 202
  .endr

  /* Multiply result into ALU operands, multiply and branch compare */
  .irp distance, 1, 2, 3, 4, 5
  op1 addi a2, x0, 7
  op1 mul a1, a2, a2
  spacer \distance
  bundle
  add a3, a1, x0
  mul a5, a1, a2
  endb
  chk a3, 49
  chk a5, 343
  op1 addi t6, x0, 49
  op1 mul a1, a2, a2
  spacer \distance
  opl beq a1, t6, 1f
  opl j test_fail_local
1:
  .endr

  /* Divide result into an ALU operand */
  .irp distance, 1, 2, 3, 4, 5
  op1 addi a2, x0, 1000
  op1 addi a6, x0, 7
  op1 divu a1, a2, a6
  spacer \distance
  op1 add a3, a1, a1
  chk a3, 284
  .endr

  /* Chain of dependent operations, one a bundle */
  op1 addi a1, x0, 1
  op1 slli a1, a1, 3
  op1 lw a2, 0(s0)
  op1 mul a1, a1, a2
  op1 sw a1, 8(s1)
  op1 lw a3, 8(s1)
  op1 addi a3, a3, 1
  chk a3, 809

  /* Two results of one bundle read in the next */
  bundle
  lw a2, 4(s0)
  addi a1, x0, 3
  endb
  op1 add a3, a1, a2
  chk a3, 205

  test_pass

test_fail_local:
  op1 addi t5, x0, 999
  opl j test_fail
