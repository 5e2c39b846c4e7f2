/* Uncorrectable register words that a newer result in the bypass replaces */

#include "bundle.h"

#define GPR_MARK 0x5afe0003
#define ACC_MARK 0x5afe0004

  .text
  .globl test_main
test_main:
  /*
   * Writing the marks arms the testbench, which flips two stored bits of x7 and acc1 a
   * cycle after each write. Each register is then written again and read at once, so
   * the read takes the new value from the bypass while the file still holds the
   * uncorrectable word. A bypassed operand carries no error flag, so nothing traps.
   */
  li32 t2, GPR_MARK
  li32 a2, ACC_MARK
  op1 accwr acc1, a2, a2
  .rept 12
  op1 addi x0, x0, 0
  .endr

  /* Distance 1, from EX2 */
  op1 addi t2, x0, 21
  op1 addi a1, t2, 1
  chk a1, 22
  op1 accclr acc1
  op1 accrdl a3, acc1
  chk a3, 0

  /* Distances 2 and 3, from CK and WB, after fresh upsets */
  li32 t2, GPR_MARK
  op1 accwr acc1, a2, a2
  .rept 12
  op1 addi x0, x0, 0
  .endr
  op1 addi t2, x0, 31
  op1 addi a4, x0, 1
  op1 addi a1, t2, 1
  chk a1, 32
  op1 accclr acc1
  op1 addi a4, x0, 2
  op1 addi a5, x0, 3
  op1 accrdl a3, acc1
  chk a3, 0

  /* A multiply-accumulate onto the fresh value */
  op1 accwr acc1, a2, a2
  .rept 12
  op1 addi x0, x0, 0
  .endr
  op1 accwr acc1, a4, x0
  op1 mac acc1, a4, a4
  op1 accrdl a3, acc1
  chk a3, 6
  test_pass
