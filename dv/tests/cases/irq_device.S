/* Interrupts and withheld groups around device FIFO loads, each load popping the FIFO once */

#include "irq.inc"

#define DEV_FIFO 0x80010000
#define ITERATIONS 300
#define PULSES 25

  .text
  .globl test_main
  .globl device_mark
test_main:
  priv_install
  irq_install
  li32 s3, DEV_FIFO
  li32 a4, ITERATIONS
  opl csrsi mstatus, 8

  /*
   * The marked bundle holds the FIFO load beside the value that the testbench
   * upsets, so a flipped pass is withheld after the load has issued and its
   * replay must take the held response.
   */
  bundle
device_mark:
  lui t1, 0x7ec01
#if NUM_SLOTS >= 4
  lw a1, 0(s3)
#endif
  endb
#if NUM_SLOTS < 4
  op1 lw a1, 0(s3)
#endif
  bundle
  add s4, s4, a1
  last
  addi a4, a4, -1
  endb
  opl bne a4, x0, device_mark

  /* Let the last pulses in, then check the pop count and every entry point */
  wait_cycle 6000
  opl csrci mstatus, 8
  chk s5, PULSES
  op1 lw a2, 4(s3)
  chk a2, ITERATIONS
  chk_log_aligned
  test_pass

  .balign BUNDLE_BYTES
irq_body:
  opl jalr x0, 0(t4)

  irq_handler
  irq_log_space PULSES
