/* Data written by DMA and used after the flag that follows it */

#include "bundle.h"

#define MAILBOX_FLAG 0x00102000
#define POLL_LIMIT 20000

  .text
  .globl test_main
test_main:
  li32 s0, MAILBOX_FLAG
  li32 s1, POLL_LIMIT

  /* Poll the flag, which DMA writes after the payload's write response */
.Lpoll:
  op1 lw a3, 0(s0)
  opl bne a3, x0, .Lready
  op1 addi s1, s1, -1
  opl bne s1, x0, .Lpoll
  chk s1, 1
.Lready:
  chk a3, 1

  /* Sum the sixteen payload words */
  bundle
  addi s2, s0, 16
  addi s3, x0, 16
  endb
  op1 addi a4, x0, 0
.Lsum:
  op1 lw a5, 0(s2)
  bundle
  add a4, a4, a5
  addi s2, s2, 4
  endb
  op1 addi s3, s3, -1
  opl bne s3, x0, .Lsum
  chk a4, 0x67487878
  op1 lw a5, 76(s0)
  chk a5, 0x6dfc0f0f

  test_pass
