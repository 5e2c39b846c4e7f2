/* Accumulator chains at the saturation edges, read back at once, and MULQ rounding edges */

#include "bundle.h"

/* Multiply slot in the second group of a split bundle, or the other multiply slot */
#if NUM_SLOTS == 4
#define MUL_HIGH 1
#else
#define MUL_HIGH HALF_SLOT
#endif

  /* One accumulator operation alone in its bundle, in the given slot */
  .macro link op, acc, rs1, rs2, where
  bundle
  slot \where
  \op \acc, \rs1, \rs2
  endb
  .endm

  /* Both words of an accumulator in the next bundle */
  .macro readback acc, high, low
  bundle
  accrdh a4, \acc
  accrdl a5, \acc
  endb
  chk a4, \high
  chk a5, \low
  .endm

  /* ACCRD with one shift right behind the write of the accumulator */
  .macro rounded low, high, shift, value
  op1 accwr acc2, \low, \high
  op1 accrd a4, acc2, \shift
  chk a4, \value
  .endm

  .data
  .balign 16
mulq15_rows:
  .word 0x00008000, 0x00008000, 0x00007fff
  .word 0x00008000, 0x00007fff, 0xffff8001
  .word 0x00004000, 0x00000001, 0x00000001
  .word 0x0000c000, 0x00000001, 0x00000000
  .word 0x0000bfff, 0x00000001, 0xffffffff
  .word 0x12348000, 0xabcd8000, 0x00007fff
  .word 0x00007fff, 0x00007fff, 0x00007ffe
  .word 0x00000001, 0x00000001, 0x00000000
  .word 0x0000ffff, 0x0000ffff, 0x00000000
  .word 0x00018000, 0x7fff8000, 0x00007fff
  .word 0xffffc000, 0xffff8000, 0x00004000
mulq31_rows:
  .word 0x80000000, 0x80000000, 0x7fffffff
  .word 0x80000000, 0x7fffffff, 0x80000001
  .word 0x00008000, 0x00008000, 0x00000001
  .word 0xffff8000, 0x00008000, 0x00000000
  .word 0xffff7fff, 0x00008000, 0xffffffff
  .word 0x40000000, 0x40000000, 0x20000000
  .word 0x7fffffff, 0x7fffffff, 0x7ffffffe
  .word 0xffffffff, 0xffffffff, 0x00000000
  .word 0xffffffff, 0x00000001, 0x00000000
  .word 0x40000000, 0xc0000000, 0xe0000000
  .word 0x00010000, 0x00004000, 0x00000001

  .text
  .globl test_main
test_main:
  table_two mulq15, mulq15_rows, 11, 0x100
  table_two mulq31, mulq31_rows, 11, 0x200

  op1 addi t0, x0, 1
  op1 addi t1, x0, -1
  li32 t2, 0x80000000
  li32 s6, 0x7fffffff

  /* From the largest value, each link read back in the next bundle */
  op1 accwr acc0, t1, s6
  link macs, acc0, t0, t0, 0
  readback acc0, 0x7fffffff, 0xffffffff
  link mac, acc0, t0, t0, MUL_HIGH
  readback acc0, 0x80000000, 0x00000000
  link msus, acc0, t0, t0, 0
  readback acc0, 0x80000000, 0x00000000
  link msu, acc0, t0, t0, MUL_HIGH
  readback acc0, 0x7fffffff, 0xffffffff
  link macs, acc0, t1, t0, 0
  readback acc0, 0x7fffffff, 0xfffffffe
  link msus, acc0, t1, t0, MUL_HIGH
  readback acc0, 0x7fffffff, 0xffffffff
  link msus, acc0, t1, t0, 0
  readback acc0, 0x7fffffff, 0xffffffff

  /* The same links back to back, across the halves, read once */
  op1 accwr acc0, t1, s6
  link macs, acc0, t0, t0, MUL_HIGH
  link mac, acc0, t0, t0, 0
  link msus, acc0, t0, t0, MUL_HIGH
  link msu, acc0, t0, t0, 0
  link macs, acc0, t1, t0, MUL_HIGH
  readback acc0, 0x7fffffff, 0xfffffffe

  /* Products of the smallest word, saturating both ways */
  op1 accclr acc1
  link macs, acc1, t2, t2, 0
  link macs, acc1, t2, t2, MUL_HIGH
  readback acc1, 0x7fffffff, 0xffffffff
  link msus, acc1, t2, s6, MUL_HIGH
  link msu, acc1, t2, t2, 0
  readback acc1, 0x3fffffff, 0xffffffff
  link msus, acc1, t2, t2, MUL_HIGH
  readback acc1, 0xffffffff, 0xffffffff
  link msus, acc1, t2, t2, 0
  link msus, acc1, t2, t2, MUL_HIGH
  readback acc1, 0x80000000, 0x00000000
  link mac, acc1, t2, s6, 0
  link macs, acc1, s6, s6, MUL_HIGH
  readback acc1, 0x7fffffff, 0x80000001

  /* A write in one half and a link in the other half of the next bundle */
  bundle
  accwr acc3, t1, s6
  slot MUL_HIGH
  accclr acc1
  endb
  bundle
  macs acc1, t1, t1
  slot MUL_HIGH
  macs acc3, t0, t0
  endb
  readback acc3, 0x7fffffff, 0xffffffff
  readback acc1, 0x00000000, 0x00000001

  /* A MULQ31 result taken at once by a link */
  bundle
  mulq31 a6, t2, t2
  endb
  link mac, acc1, a6, t0, MUL_HIGH
  readback acc1, 0x00000000, 0x80000000

  /* ACCRD rounding and saturation, right behind the write */
  .irp pair, "0, 0x7fffffff", "1, 0x7fffffff", "15, 0x7fffffff", "31, 0x7fffffff", "32, 0x7fffffff", "33, 0x40000000", "62, 2", "63, 1"
  rounded t1, s6, \pair
  .endr
  .irp pair, "0, 0x80000000", "1, 0x80000000", "31, 0x80000000", "32, 0x80000000", "33, 0xc0000000", "62, 0xfffffffe", "63, 0xffffffff"
  rounded x0, t2, \pair
  .endr
  .irp pair, "0, 0xffffffff", "1, 0", "63, 0"
  rounded t1, t1, \pair
  .endr
  .irp pair, "0, 0x7fffffff", "1, 0x40000000", "15, 0x00010000", "31, 1", "32, 0"
  rounded s6, x0, \pair
  .endr
  .irp pair, "0, 0x80000000", "1, 0xc0000000", "15, 0xffff0000", "31, 0xffffffff", "32, 0"
  rounded t2, t1, \pair
  .endr
  .irp pair, "0, 0x7fffffff", "15, 0x00030000", "31, 3", "32, 2", "33, 1"
  rounded t2, t0, \pair
  .endr
  test_pass
