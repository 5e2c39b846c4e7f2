/* Device loads and stores against the testbench device, each on the bus exactly once */

#include "bundle.h"

#define DEV_RAM 0x80000000
#define DEV_FIFO 0x80010000
#define DEV_ERROR 0x80020000

  .data
  .balign 16
cells:
  .word 0x11111111
  .word 0x22222222

  .text
  .globl test_main
test_main:
  trap_record_install
  la32 s0, cells
  li32 s1, DEV_RAM
  li32 s2, DEV_FIFO
  li32 s3, DEV_ERROR
  li32 s4, DEVICE_ADDR
  li32 a1, 0xabcd0123

  /* Receive FIFO words in order, then the pop count */
  op1 lw a3, 0(s2)
  chk a3, 0x12345678
  op1 lw a3, 0(s2)
  chk a3, 0xb06bd031
  op1 lw a3, 4(s2)
  chk a3, 2

  /* A byte load pops a whole word */
  op1 lbu a3, 1(s2)
  chk a3, 0x49
  op1 lw a3, 4(s2)
  chk a3, 3

  /* Device RAM after reset, a word store and a byte store read back */
  op1 lw a3, 16(s1)
  chk a3, 0xda5a5a4a
  op1 sw a1, 16(s1)
  op1 lw a3, 16(s1)
  chk a3, 0xabcd0123
  op1 sb x0, 17(s1)
  op1 lhu a3, 16(s1)
  chk a3, 0x0023

  /* Device store in slot 0 acknowledged before the device load in slot 1 */
  bundle
  sw a1, 32(s1)
  lw a3, 32(s1)
  endb
  chk a3, 0xabcd0123

  /* TCM store in slot 0 with a FIFO load in slot 1 */
  bundle
  sw a1, 0(s0)
  lw a3, 0(s2)
  endb
  chk a3, 0xecdac3a3
  op1 lw a3, 0(s0)
  chk a3, 0xabcd0123

  /* A faulting slot 0 keeps the FIFO load of slot 1 off the bus until the return */
  bundle
.Lsite1:
  lw a4, 2(s0)
  lw a3, 0(s2)
  endb
  chk_trap 1, CAUSE_LOAD_MISALIGNED, .Lsite1, 0x00100002
  chk a3, 0x8b123d5c
  op1 lw a3, 4(s2)
  chk a3, 5

  /* Error responses fault the load, with the bus read made once */
  op1 addi a3, x0, 0x55
  bundle
.Lsite2:
  lw a3, 8(s3)
  endb
  chk_trap 2, CAUSE_LOAD_ACCESS, .Lsite2, DEV_ERROR + 8
  chk a3, 0x55
  bundle
.Lsite3:
  lw a3, 12(s4)
  endb
  chk_trap 3, CAUSE_LOAD_ACCESS, .Lsite3, DEVICE_ADDR + 12

  test_pass

  trap_record_handler
