/* Registers x32 to x63 through the 6-bit DSP fields */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  /* Write every upper register from the lower half */
  .irp reg, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 48, 49, 50, 51, 52, 53, 54, 55, 56, 57, 58, 59, 60, 61, 62, 63
  op1 addi a1, x0, 3 * \reg
  op1 mov x\reg, a1
  .endr

  /* Read every one back into the lower half */
  .irp reg, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47, 48, 49, 50, 51, 52, 53, 54, 55, 56, 57, 58, 59, 60, 61, 62, 63
  op1 mov a3, x\reg
  chk a3, 3 * \reg
  .endr

  /* Upper registers as operands and destinations */
  bundle
  sadd x40, x32, x63
  ssub x41, x63, x32
  dmax x42, x33, x62
  mov x43, x0
  mulq31 x44, x60, x61
  endb
  bundle
  mov a3, x40
  mov a4, x41
  mov a5, x42
  mov a6, x43
  endb
  chk a3, 285
  chk a4, 93
  chk a5, 186
  chk a6, 0
  op1 mov a3, x44
  chk a3, 0

  /* Moves both ways in one bundle */
  li32 a1, 0x5555aaaa
  bundle
  mov x50, a1
  mov a2, x51
  mov x52, x53
  mov s0, x54
  endb
  chk a2, 153
  chk s0, 162
  bundle
  mov a3, x50
  mov a4, x52
  endb
  chk a3, 0x5555aaaa
  chk a4, 159

  /* x0 as a move destination */
  op1 mov x0, x63
  op1 mov a3, x0
  chk a3, 0

  /* Forwarding between upper registers */
  op1 mov x60, a1
  op1 sneg x61, x60
  op1 sabs x62, x61
  op1 mov a3, x62
  chk a3, 0x5555aaaa

  /* Multiply-accumulate from upper registers */
  op1 accclr acc0
  op1 mac acc0, x56, x57
  op1 mac acc0, x58, x59
  op1 accrdl a3, acc0
  chk a3, 168 * 171 + 174 * 177

  test_pass
