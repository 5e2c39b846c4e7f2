/* Loads and stores of every size */

#include "bundle.h"

  .data
  .balign 16
pattern:
  .word 0x80ff7f01
  .word 0x12345678
  .word 0xfedcba98
  .word 0x00000000
scratch:
  .space 32

  .text
  .globl test_main
test_main:
  la32 s0, pattern
  la32 s1, scratch

  /* Sign and zero extension */
  op1 lb a3, 0(s0)
  chk a3, 0x01
  op1 lb a3, 1(s0)
  chk a3, 0x7f
  op1 lb a3, 2(s0)
  chk a3, 0xffffffff
  op1 lb a3, 3(s0)
  chk a3, 0xffffff80
  op1 lbu a3, 3(s0)
  chk a3, 0x80
  op1 lbu a3, 2(s0)
  chk a3, 0xff
  op1 lh a3, 0(s0)
  chk a3, 0x7f01
  op1 lh a3, 2(s0)
  chk a3, 0xffff80ff
  op1 lhu a3, 2(s0)
  chk a3, 0x80ff
  op1 lw a3, 0(s0)
  chk a3, 0x80ff7f01
  op1 lw a3, 4(s0)
  chk a3, 0x12345678
  op1 lw a3, 8(s0)
  chk a3, 0xfedcba98

  /* Negative and positive offsets */
  op1 addi s2, s0, 8
  op1 lw a3, -4(s2)
  chk a3, 0x12345678
  op1 lhu a3, -2(s2)
  chk a3, 0x1234
  op1 lbu a3, 1(s2)
  chk a3, 0xba

  /* Stores of each size, read back at each size */
  li32 a1, 0xa1b2c3d4
  op1 sw a1, 0(s1)
  op1 lw a3, 0(s1)
  chk a3, 0xa1b2c3d4
  op1 sb a1, 1(s1)
  op1 lw a3, 0(s1)
  chk a3, 0xa1b2d4d4
  op1 sh a1, 2(s1)
  op1 lw a3, 0(s1)
  chk a3, 0xc3d4d4d4
  op1 sb x0, 3(s1)
  op1 lw a3, 0(s1)
  chk a3, 0x00d4d4d4
  op1 sh x0, 0(s1)
  op1 lw a3, 0(s1)
  chk a3, 0x00d40000
  op1 lh a3, 2(s1)
  chk a3, 0x00d4
  op1 lb a3, 2(s1)
  chk a3, 0xffffffd4

  /* Every byte lane of a word */
  li32 a1, 0x11
  op1 sw x0, 4(s1)
  op1 sb a1, 4(s1)
  op1 addi a1, a1, 0x11
  op1 sb a1, 5(s1)
  op1 addi a1, a1, 0x11
  op1 sb a1, 6(s1)
  op1 addi a1, a1, 0x11
  op1 sb a1, 7(s1)
  op1 lw a3, 4(s1)
  chk a3, 0x44332211

  /* Words in each DTCM bank */
  li32 a1, 0x100
  op1 sw a1, 0(s1)
  op1 addi a1, a1, 1
  op1 sw a1, 4(s1)
  op1 addi a1, a1, 1
  op1 sw a1, 8(s1)
  op1 addi a1, a1, 1
  op1 sw a1, 12(s1)
  op1 addi a1, a1, 1
  op1 sw a1, 16(s1)
  op1 addi a1, a1, 1
  op1 sw a1, 20(s1)
  op1 addi a1, a1, 1
  op1 sw a1, 24(s1)
  op1 addi a1, a1, 1
  op1 sw a1, 28(s1)
  op1 lw a3, 0(s1)
  chk a3, 0x100
  op1 lw a3, 12(s1)
  chk a3, 0x103
  op1 lw a3, 28(s1)
  chk a3, 0x107

  /* Stack at the top of the smallest DTCM */
  li32 a1, 0x5a5a
  op1 sw a1, -4(sp)
  op1 lw a3, -4(sp)
  chk a3, 0x5a5a

  /* Loads into x0 are dropped */
  op1 lw x0, 0(s0)
  op1 add a3, x0, x0
  chk a3, 0

  test_pass
