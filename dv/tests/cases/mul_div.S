/* RV32M multiply and divide */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  /* Multiply, all four halves */
  li32 a1, 0x12345678
  li32 a2, 0x9abcdef0
  op1 mul a3, a1, a2
  chk a3, 0x242d2080
  op1 mulh a3, a1, a2
  chk a3, 0xf8cc93d6
  op1 mulhu a3, a1, a2
  chk a3, 0x0b00ea4e
  op1 mulhsu a3, a2, a1
  chk a3, 0xf8cc93d6
  op1 mulhsu a3, a1, a2
  chk a3, 0x0b00ea4e

  li32 a1, 0x80000000
  op1 mulh a3, a1, a1
  chk a3, 0x40000000
  op1 mul a3, a1, a1
  chk a3, 0
  li32 a1, -1
  li32 a2, 0xffffffff
  op1 mulhsu a3, a1, a2
  chk a3, 0xffffffff
  op1 mulhu a3, a1, a2
  chk a3, 0xfffffffe
  op1 mulh a3, a1, a2
  chk a3, 0

  /* Signed divide rounds toward zero */
  li32 a1, 7
  li32 a2, -2
  op1 div a3, a1, a2
  chk a3, -3
  op1 rem a3, a1, a2
  chk a3, 1
  li32 a1, -7
  li32 a2, 2
  op1 div a3, a1, a2
  chk a3, -3
  op1 rem a3, a1, a2
  chk a3, -1

  /* Unsigned divide */
  li32 a1, 0xffffffff
  li32 a2, 2
  op1 divu a3, a1, a2
  chk a3, 0x7fffffff
  op1 remu a3, a1, a2
  chk a3, 1

  /* Divide by zero */
  li32 a1, 0x12345
  op1 div a3, a1, x0
  chk a3, -1
  op1 divu a3, a1, x0
  chk a3, 0xffffffff
  op1 rem a3, a1, x0
  chk a3, 0x12345
  op1 remu a3, a1, x0
  chk a3, 0x12345

  /* Signed overflow */
  li32 a1, 0x80000000
  li32 a2, -1
  op1 div a3, a1, a2
  chk a3, 0x80000000
  op1 rem a3, a1, a2
  chk a3, 0

  /* Multiply and divide in every multiply slot */
  li32 a1, 123456
  li32 a2, 7
  bundle
  mul s0, a1, a2
  divu s1, a1, a2
#if NUM_SLOTS == 8
  slot 4
  remu s2, a1, a2
  mulhu s3, a1, a2
#endif
  endb
  chk s0, 864192
  chk s1, 17636
#if NUM_SLOTS == 8
  chk s2, 4
  chk s3, 0
#endif

  /* Back-to-back dependent multiplies and divides */
  op1 mul s4, a1, a2
  op1 mul s4, s4, a2
  op1 div s5, s4, a2
  op1 div s5, s5, a2
  chk s4, 6049344
  chk s5, 123456

  test_pass
