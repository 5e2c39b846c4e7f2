/* A divide behind a device load with an error response is not waited for */

#include "bundle.h"

#define DEV_ERROR 0x80020000
#define DIVIDEND 1000003
#define DIVISOR 7
#define SENTINEL 0x5a

/* The later multiply slot, in the second group of a mandatory bundle on every paired build */
#if NUM_SLOTS == 8
#define LATE_SLOT 4
#else
#define LATE_SLOT 1
#endif

  /*
   * Register use: x21 points at the error region, x8 and x9 are the divide operands, x15 the
   * quotient and x16 its sum, x19 the latency table. x18 holds mcycle at the start of a pass
   * and the handler returns mcycle in x13, mcause in x28, mepc in x29 and mtval in x3, and
   * counts the traps in x27. x25 holds the latency of the pass without a divide, x20 the
   * cycle that a split bundle may add and x24 a bit for each pass whose trap came late.
   */

  /*
   * Time one faulting load in slot 0 with a divide in a later slot, or none for slot 0. Each
   * pass starts at a serializing mcycle read, so no older group or divide is in flight.
   */
  .macro timed_pass index, divide_slot
  op1 addi x6, x0, SENTINEL
  opl csrr x18, mcycle
  bundle
.Lload\index:
  lw x6, 4 * \index(x21)
  .if \divide_slot
  slot \divide_slot
  divu x15, x8, x9
  .endif
  endb
  bundle
  add x16, x16, x15
  addi x8, x8, 37
  endb

  /* Record the latency and check the trap */
  op1 sub x14, x13, x18
  op1 sw x14, 4 * \index(x19)
  chk x27, \index + 1
  chk x28, CAUSE_LOAD_ACCESS
  chka x29, .Lload\index
  chk x3, DEV_ERROR + 4 * \index
  chk x6, SENTINEL

  /* Compare with the pass without a divide */
  .if \divide_slot
  chk x15, (DIVIDEND + 37 * \index) / DIVISOR
  op1 sub x14, x14, x25
  .if \divide_slot >= HALF_SLOT
  op1 sltu x22, x20, x14
  .else
  op1 sltu x22, x0, x14
  .endif
  op1 slli x22, x22, \index
  op1 or x24, x24, x22
  .else
  op1 addi x25, x14, 0
  .endif
  .endm

  /* Passes without a divide, with one in slot 1 and with one in the later slot */
  .macro pass_set none, early, late
  timed_pass \none, 0
  timed_pass \early, 1
  timed_pass \late, LATE_SLOT
  .endm

  .text
  .globl test_main
test_main:
  la32 t0, trap_timed
  opl csrw mtvec, t0
  li32 x21, DEV_ERROR
  li32 x8, DIVIDEND
  li32 x9, DIVISOR
  la32 x19, latencies

  /*
   * Allow the split cycle in mandatory mode on a paired build alone. A run without the local
   * window faults on both reads and keeps the defaults, mandatory and paired.
   */
  li32 x20, 2
  op1 addi x22, x0, 0
  la32 x23, LRW_BASE
  op1 lw x20, 0(x23)
  op1 lw x22, 4(x23)
  op1 srli x20, x20, 1
  op1 andi x20, x20, 1
  op1 srli x22, x22, 4
  bundle
  andi x22, x22, 1
  addi x27, x0, 0
  endb
  op1 xori x22, x22, 1
  bundle
  and x20, x20, x22
  addi x24, x0, 0
  endb

  /* Response latencies of 1, 6 and 12 cycles, in the .args sidecar */
  pass_set 0, 1, 2
  pass_set 3, 4, 5
  pass_set 6, 7, 8
  chk x27, 9

  /* Fail on any late trap only now, so that every mode runs every pass */
  chk x24, 0
  test_pass

  /* Record mcycle first, then the trap, and return past the trapping slot */
  bundle
trap_timed:
  last
  csrr x13, mcycle
  endb
  opl csrr x28, mcause
  opl csrr x29, mepc
  opl csrr x3, mtval
  bundle
  addi x27, x27, 1
  addi t6, x29, 4
  endb
  op1 addi t5, x0, CAUSE_ECALL_M
  opl bne x28, t5, .Ltrap_return
  op1 addi t5, x0, EXIT_SYSCALL
  opl bne a7, t5, .Ltrap_return
  opl j test_trap_end
.Ltrap_return:
  opl csrw mepc, t6
  opl mret

  .data
  .balign 4
latencies:
  .space 4 * 9
