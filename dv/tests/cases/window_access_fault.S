/* Window accesses that the APB would refuse */

#include "bundle.h"

/* Offsets from the window base, and from the upper base 0x800 above it */
#define UPPER 0x800
#define CFG_ID 0x004
#define SPARE 0x008
#define PH_START0 0x400
#define PH_SPARE0 0x40c
#define IRQ_SPARE 0x900
#define SAFE_FAULTY 0xc04
#define SAFE_CLEAR 0xc08
#define CNT_REPLAY 0xc50
#define SAFE_SPARE 0xc8c
#define ST_STATUS 0xe08

  /* One window access in slot 0 that must fault with the given cause at base plus offset */
  .macro window_fault op, reg, base, offset, cause, count
.Lfault_\count:
  .if \offset >= UPPER
  op1 \op \reg, \offset - UPPER(\base)
  .else
  op1 \op \reg, \offset(\base)
  .endif
  chk_trap \count, \cause, .Lfault_\count, LRW_BASE + \offset
  .endm

  .text
  .globl test_main
test_main:
  trap_record_install
  la32 s0, LRW_BASE
  la32 s3, LRW_BASE + UPPER
  li32 s1, 0x5a5a5a5a
  op1 lw s2, CFG_ID(s0)

  /* Offsets that no register decodes */
  window_fault lw, a0, s0, SPARE, CAUSE_LOAD_ACCESS, 1
  window_fault sw, s1, s0, SPARE, CAUSE_STORE_ACCESS, 2
  window_fault lw, a0, s0, PH_SPARE0, CAUSE_LOAD_ACCESS, 3
  window_fault sw, s1, s0, PH_SPARE0, CAUSE_STORE_ACCESS, 4
  window_fault lw, a0, s3, IRQ_SPARE, CAUSE_LOAD_ACCESS, 5
  window_fault sw, s1, s3, SAFE_SPARE, CAUSE_STORE_ACCESS, 6

  /* Stores to read-only registers write nothing */
  window_fault sw, s1, s0, CFG_ID, CAUSE_STORE_ACCESS, 7
  window_fault sw, s1, s3, SAFE_FAULTY, CAUSE_STORE_ACCESS, 8
  window_fault sw, s1, s3, CNT_REPLAY, CAUSE_STORE_ACCESS, 9
  window_fault sw, s1, s3, ST_STATUS, CAUSE_STORE_ACCESS, 10
  op1 lw a1, CFG_ID(s0)
  chkr a1, s2
  op1 lw a1, CNT_REPLAY - UPPER(s3)
  chk a1, 0

  /* SAFE_CLEAR is write-only and reads zero without a fault */
  op1 lw a1, SAFE_CLEAR - UPPER(s3)
  chk a1, 0
  chk s11, 10

  /* The phase table exists in the paired scheme only */
  op1 andi t1, s2, 0x10
  opl beq t1, x0, .Lpaired
  window_fault lw, a0, s0, PH_START0, CAUSE_LOAD_ACCESS, 11
  window_fault sw, s1, s0, PH_START0, CAUSE_STORE_ACCESS, 12
.Lpaired:
  test_pass

  trap_record_handler
