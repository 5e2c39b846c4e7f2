/* Divides in the second half of a bundle whose slot-1 load is retried behind its slot-0 store */

#include "bundle.h"

#define DEVICE_WORD 0x80000100

  .text
  .globl test_main
test_main:
  li32 s0, LRW_BASE
  li32 s1, DEVICE_WORD
  li32 a1, 1000
  li32 a2, 7
  op1 lw a3, 0x7f4(s0)
  op1 addi a3, a3, 0x40

  /* Window store and window load of one register, with a divide after them */
  bundle
  sw a3, 0x7f4(s0)
  lw a4, 0x7f4(s0)
  slot HALF_SLOT
  div t0, a1, a2
  endb
  op1 addi t1, t0, 1
  chkr a4, a3
  chk t1, 143

  /* Two divides, the second group's in both multiply slots */
  op1 addi a3, a3, 0x40
  bundle
  sw a3, 0x7f4(s0)
  lw a4, 0x7f4(s0)
  slot HALF_SLOT
  rem t0, a1, a2
  divu t2, a1, a2
  endb
  chkr a4, a3
  chk t0, 6
  chk t2, 142

  /* Device store and device load of one word */
  li32 a5, 0x1234abcd
  bundle
  sw a5, 0(s1)
  lw a4, 0(s1)
  slot HALF_SLOT
  div t0, a1, a2
  endb
  chkr a4, a5
  chk t0, 142
  test_pass
