/* Steps, halts and interrupts among bundles that all load from the device */

#include "irq.inc"

#define DEV_RAM 0x80000000
#define IRQ_SOURCE 17

  .text
  .globl test_main
  .globl step_start
  .globl halt_loop
test_main:
  priv_install
  irq_install
  li32 s3, DEV_RAM

  /* The debug sidecar steps from step_start over three device loads */
  bundle
step_start:
  addi s7, s7, 1
  endb
  op1 lw a1, 0(s3)
  op1 lw a2, 4(s3)
  op1 lw a3, 8(s3)
  chk a1, DEV_RAM ^ 0x5a5a5a5a
  chk a3, (DEV_RAM + 8) ^ 0x5a5a5a5a

  /* Spin until the debug port halts the loop and clears s4 */
  op1 addi s4, x0, 1
  op1 addi s7, x0, 0
  bundle
halt_loop:
  lw a4, 0(s3)
  addi s7, s7, 1
  endb
  bundle
  lw a5, 4(s3)
  last
  bne s4, x0, halt_loop
  endb
  op1 slti a1, s7, 4
  chk a1, 0

  /* Spin until the interrupt handler clears s4 */
  op1 addi s4, x0, 1
  op1 addi s7, x0, 0
  opl csrsi mstatus, 8
  bundle
.Lirq_loop:
  lw a4, 0(s3)
  addi s7, s7, 1
  endb
  bundle
  lw a5, 4(s3)
  last
  bne s4, x0, .Lirq_loop
  endb
  opl csrci mstatus, 8
  op1 slti a1, s7, 4
  chk a1, 0
  chk s5, 1
  chk_log 0, IRQ_SOURCE, 0x05
  chk_log_aligned
  test_pass

  .balign BUNDLE_BYTES
irq_body:
  bundle
  addi s4, x0, 0
  last
  jalr x0, 0(t4)
  endb

  irq_handler
  irq_log_space 1
