/* A FIFO load whose shadow address is forced wrong stays off the bus, replays and pops once */

#include "bundle.h"

#define DEV_FIFO 0x80010000

  .text
  .globl test_main
test_main:
  li32 s2, DEV_FIFO

  /* The testbench forces the shadow address of this load */
  op1 lw a3, 0(s2)
  chk a3, 0x12345678

  /* The FIFO was read once */
  op1 lw a3, 4(s2)
  chk a3, 1

  test_pass
