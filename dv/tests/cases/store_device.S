/* Stores and device accesses in one bundle */

#include "bundle.h"

#define DEV_RAM 0x80000100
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
  la32 s2, LRW_BASE
  li32 s3, DEV_FIFO
  li32 s4, DEV_ERROR
  li32 a1, 0xabcd0123

  /* TCM store in slot 0 drains before the device load in slot 1 */
  bundle
  sw a1, 0(s0)
  lw s7, 0(s1)
  endb
  chk s7, 0xda5a5b5a
  op1 lw a3, 0(s0)
  chk a3, 0xabcd0123

  /* Byte store with a halfword window load, which faults */
  op1 addi s7, x0, 0x77
  bundle
  sb x0, 3(s0)
.Lsite1:
  lhu s7, 0(s2)
  endb
  chk_trap 1, CAUSE_LOAD_ACCESS, .Lsite1, LRW_BASE
  chk s7, 0x77
  op1 lw a3, 0(s0)
  chk a3, 0x00cd0123

  /* Device store in slot 0, TCM load in slot 1 */
  bundle
  sw a1, 4(s1)
  lw s7, 4(s0)
  endb
  chk s7, 0x22222222
  op1 lw a3, 4(s1)
  chk a3, 0xabcd0123

  /* Device halfword store, then a device load of the next word */
  bundle
  sh a1, 8(s1)
  lw s7, 12(s1)
  endb
  chk s7, 0xda5a5b56
  op1 lw a3, 8(s1)
  chk a3, 0xda5a0123

  /* Device byte store, then a load of the same word */
  bundle
  sb a1, 14(s1)
  lw s7, 12(s1)
  endb
  chk s7, 0xda235b56

  /* Device store with a FIFO load, which pops once */
  bundle
  sw a1, 16(s1)
  lw s7, 0(s3)
  endb
  chk s7, 0x12345678
  op1 lw a3, 4(s3)
  chk a3, 1
  op1 lw a3, 16(s1)
  chk a3, 0xabcd0123

  /* Device store, then a device read that faults; the store still lands */
  op1 addi s7, x0, 0x77
  bundle
  sw a1, 20(s1)
.Lsite2:
  lw s7, 0(s4)
  endb
  chk_trap 2, CAUSE_LOAD_ACCESS, .Lsite2, DEV_ERROR
  chk s7, 0x77
  op1 lw a3, 20(s1)
  chk a3, 0xabcd0123

  test_pass

  trap_record_handler
