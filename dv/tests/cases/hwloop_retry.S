/* Hardware loops whose last bundle holds a load that is retried behind an older access */

#include "bundle.h"

#define DEV_FIFO 0x80010000

  .data
  .balign 16
cells:
  .word 0x8081a2a3

  .text
  .globl test_main
test_main:
  la32 s0, cells
  li32 s2, DEV_FIFO
  li32 s3, LRW_BASE

  /* FIFO load behind a DTCM load, counts of 3 and 4 */
  .irp count, 3, 4
  op1 lw s4, 4(s2)
  op1 addi s1, x0, 0
  op1 addi s6, x0, 0
  li32 a1, \count
  opl lpsetup 0, a1, 2
  op1 addi s1, s1, 1
  bundle
  slot 1
  addi s6, s6, 5
  endb
  bundle
  lb a4, 0(s0)
  lw a5, 0(s2)
  endb
  chk s1, \count
  chk s6, 5 * \count
  op1 lw s5, 4(s2)
  op1 sub s5, s5, s4
  chk s5, \count
  .endr

#if NUM_SLOTS >= 4
  /* The same with a serializing operation in the last slot */
  op1 lw s4, 4(s2)
  op1 addi s1, x0, 0
  li32 a1, 3
  opl lpsetup 0, a1, 2
  op1 addi s1, s1, 1
  op1 addi s6, s6, 1
  bundle
  lb a4, 0(s0)
  lw a5, 0(s2)
  last
  fence
  endb
  chk s1, 3
  op1 lw s5, 4(s2)
  op1 sub s5, s5, s4
  chk s5, 3
#endif

  /* Window load behind a window store of the same register */
  op1 lw a3, 0(s3)
  .irp count, 3, 4
  op1 addi s1, x0, 0
  li32 a1, \count
  opl lpsetup 0, a1, 2
  op1 addi s1, s1, 1
  op1 addi s6, s6, 1
  bundle
  sw a3, 0(s3)
  lw a6, 0(s3)
  endb
  chk s1, \count
  chkr a6, a3
  .endr

  test_pass
