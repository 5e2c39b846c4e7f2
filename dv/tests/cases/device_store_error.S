/* Device store error responses raise the bus-error interrupt */

#include "irq.inc"

#define DEV_RAM 0x80000100
#define DEV_ERROR 0x80020000
#define DEV_UNMAPPED 0x40000000
#define BUS_ERROR_SOURCE 63
#define SYNDROME_BUS_WRITE 0x80000006

  /* Offsets from the window base plus 0x800 */
#define IRQ_PENDING1 0x00c
#define SAFE_LAST 0x418
#define SAFE_LAST_PC 0x41c

  .text
  .globl test_main
test_main:
  priv_install
  irq_install
  li32 s0, DEV_ERROR
  li32 s1, DEV_RAM
  li32 s3, DEV_UNMAPPED
  la32 s4, LRW_BASE + 0x800
  la32 s7, records
  li32 a1, 0x600d0001
  opl csrsi mstatus, 8

  /* A word store that the device answers with SLVERR */
  op1 sw a1, 8(s0)
  wait_count 1, 2000
  chk_log 0, BUS_ERROR_SOURCE, 0x05

  /* A byte store to an unmapped address, answered with DECERR */
  op1 sb a1, 3(s3)
  wait_count 2, 2000
  chk_log 1, BUS_ERROR_SOURCE, 0x05

  /* A store that the device takes raises nothing, with a1 reloaded after chk_log */
  li32 a1, 0x600d0001
  op1 sw a1, 0(s1)
  spin 200
  chk s5, 2
  op1 lw a2, 0(s1)
  chk a2, 0x600d0001

  /* Syndromes and pending bits as the handler read them through the window */
  la32 s7, records
  op1 lw a2, 0(s7)
  chk a2, SYNDROME_BUS_WRITE
  op1 lw a2, 4(s7)
  chk a2, DEV_ERROR + 8
  op1 lw a2, 8(s7)
  chk a2, 0
  op1 lw a2, 12(s7)
  chk a2, SYNDROME_BUS_WRITE
  op1 lw a2, 16(s7)
  chk a2, DEV_UNMAPPED + 3
  op1 lw a2, 20(s7)
  chk a2, 0

  opl csrci mstatus, 8
  test_pass

  /*
   * Record the latest syndrome, clear the flag and read the pending bits back.
   * The read waits for the clear to reach its register, and the FENCE orders
   * the clear before MRET re-enables interrupts.
   */
  .balign BUNDLE_BYTES
irq_body:
  op1 lw s6, SAFE_LAST(s4)
  op1 sw s6, 0(s7)
  op1 lw s6, SAFE_LAST_PC(s4)
  op1 sw s6, 4(s7)
  li32 s6, 0x80000000
  op1 sw s6, IRQ_PENDING1(s4)
  op1 lw s6, IRQ_PENDING1(s4)
  op1 sw s6, 8(s7)
  opl fence
  op1 addi s7, s7, 12
  opl jr t4

  irq_handler
  irq_log_space 4

  .data
  .balign 4
records:
  .space 4 * 12
