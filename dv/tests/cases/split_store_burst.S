/* Sub-word store bursts in split bundles, which fill the store buffer */

#include "bundle.h"

  .data
  .balign 64
buffer:
  .space 256

  /* Two sub-word stores to the window and a live last slot, so the bundle splits */
  .macro burst count
  .set .Loffset, 0
  .set .Lhalf, 128
  .rept \count
  bundle
  sb a1, .Loffset(s0)
#if NUM_SLOTS > 2
  sh a2, .Lhalf(s0)
#endif
  last
  addi a3, a3, 1
  endb
  .set .Loffset, .Loffset + 5
  .set .Lhalf, .Lhalf + 4
  .endr
  .endm

  .text
  .globl test_main
test_main:
  la32 s0, buffer
  li32 a1, 0x11
  li32 a2, 0x2233
  op1 addi a3, x0, 0

  /* A burst, a load behind it and a second burst right after */
  burst 12
  op1 lbu t0, 0(s0)
  burst 12
  chk t0, 0x11
  chk a3, 24
  op1 lbu t0, 55(s0)
  chk t0, 0x11
  test_pass
