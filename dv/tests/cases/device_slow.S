/* Device loads that wait long for their response, alone and behind device stores */

#include "bundle.h"

#define DEV_RAM 0x80000000
#define ROUNDS 3

  .text
  .globl test_main
test_main:
  li32 s3, DEV_RAM

  /* Three loads answered 64, 256 and 2,000 cycles late */
  op1 lw a1, 0(s3)
  chk a1, DEV_RAM ^ 0x5a5a5a5a
  op1 lw a1, 4(s3)
  chk a1, (DEV_RAM + 4) ^ 0x5a5a5a5a
  op1 lw a1, 8(s3)
  chk a1, (DEV_RAM + 8) ^ 0x5a5a5a5a

  /* A load behind six device stores, each waiting for the one before */
  li32 s4, ROUNDS
  li32 a2, 0x31415927
.Lround:
  op1 sw a2, 32(s3)
  op1 sw s4, 36(s3)
  op1 sw a2, 40(s3)
  op1 sw s4, 44(s3)
  op1 sw a2, 48(s3)
  op1 sw s4, 52(s3)
  op1 lw a1, 44(s3)
  chkr a1, s4
  op1 addi s4, s4, -1
  opl bne s4, x0, .Lround

  /* Stores of one bundle in both memory slots, then the load */
#if NUM_SLOTS > 2
  bundle
  sw a2, 64(s3)
  sw a2, 68(s3)
  endb
  bundle
  sw s3, 72(s3)
  sw s3, 76(s3)
  endb
  op1 lw a1, 72(s3)
  chkr a1, s3
#endif

  test_pass
