/* Halts at a device load that gives way, with and without a divide behind it */

#include "bundle.h"

#define DEV_RAM 0x80000000

/* Device RAM words after reset */
#define WORD0 (DEV_RAM ^ 0x5a5a5a5a)
#define WORD1 ((DEV_RAM + 4) ^ 0x5a5a5a5a)

/*
 * Highest divide slot of the build. It is in the second half of the 8-slot builds, and the
 * other builds have divide lanes in slots 0 and 1 only.
 */
#if NUM_SLOTS == 8
#define DIV_LATE HALF_SLOT
#else
#define DIV_LATE 1
#endif

  /*
   * One pass of the debug sidecar. The sidecar requests a halt after mark_NAME commits, while
   * the load of hold_NAME is on the bus, so the halt waits at the boundary of load_NAME and
   * that bundle's load gives way. OP in SLOT is the operation behind the load.
   */
  .macro pass name, slot, op
  bundle
mark_\name:
  addi s7, s7, 1
  endb
  bundle
hold_\name:
  lw t0, 4(s2)
  endb
  bundle
load_\name:
  lw t1, 0(s2)
  slot \slot
  \op a5, s0, s1
  endb
  op1 add s3, s3, t0
  bundle
  add a6, a6, t1
  add s4, s4, a5
  endb
  op1 addi s0, s0, 37
  .endm

  .text
  .globl test_main
  .globl mark_base
  .globl load_base
  .globl mark_near
  .globl load_near
  .globl mark_late
  .globl load_late
test_main:
  trap_record_install
  li32 s2, DEV_RAM
  li32 s0, 1000003
  li32 s1, 7

  /* No divide, then a divide in slot 1 and in the highest divide slot */
  pass base, 1, add
  chk a5, 1000010
  pass near, 1, divu
  chk a5, 142862
  pass late, DIV_LATE, divu
  chk a5, 142868

  /* Every load and divide committed once after its resume */
  chk s7, 3
  chk s4, 1000010 + 142862 + 142868
  chk a6, (3 * WORD0) & 0xffffffff
  chk s3, (3 * WORD1) & 0xffffffff
  chk s11, 0
  test_pass

  trap_record_handler
