/* Store and device load in one bundle */

#include "bundle.h"

  .data
  .balign 16
cells:
  .word 0x11111111
  .word 0x22222222

  .macro expect count, cause, site, tval
  chk s11, \count
  chk t3, \cause
  chka t4, \site
  chka gp, \tval
  .endm

  .text
  .globl test_main
test_main:
  trap_record_install
  la32 s0, cells
  la32 s1, DEVICE_ADDR
  la32 s2, LRW_BASE
  li32 a1, 0xabcd0123

  /*
   * A TCM store in slot 0 commits and drains before the device load in
   * slot 1 issues. Device loads fault in this release, so the load traps.
   */
  op1 addi s7, x0, 0x77
  bundle
  sw a1, 0(s0)
.Lsite1:
  lw s7, 0(s1)
  endb
  expect 1, CAUSE_LOAD_ACCESS, .Lsite1, DEVICE_ADDR
  chk s7, 0x77
  op1 lw a3, 0(s0)
  chk a3, 0xabcd0123

  /* The same with a byte store and a halfword load of the local register window */
  bundle
  sb x0, 3(s0)
.Lsite2:
  lhu s7, 0(s2)
  endb
  expect 2, CAUSE_LOAD_ACCESS, .Lsite2, LRW_BASE
  op1 lw a3, 0(s0)
  chk a3, 0x00cd0123

  /* Device store in slot 0 faults, the TCM load in slot 1 runs after the return */
  bundle
.Lsite3:
  sw a1, 4(s1)
  lw s7, 4(s0)
  endb
  expect 3, CAUSE_STORE_ACCESS, .Lsite3, DEVICE_ADDR + 4
  chk s7, 0x22222222

  /* Device store and device load, two traps in turn */
  op1 addi s7, x0, 0x77
  bundle
.Lsite4:
  sw a1, 8(s1)
.Lsite5:
  lw s7, 12(s1)
  endb
  expect 5, CAUSE_LOAD_ACCESS, .Lsite5, DEVICE_ADDR + 12
  chk s7, 0x77

  test_pass

  trap_record_handler
