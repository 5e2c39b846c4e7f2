/* Refill errors: a code line whose refill answers SLVERR, and the device error region */

#include "bundle.h"

#define ERROR_REGION 0x80020000

  .text
  .globl test_main
test_main:
  la32 t0, ext_trap
  opl csrw mtvec, t0
  op1 addi s11, x0, 0

  /* A call into the failing line faults on its first slot */
  op1 addi a0, x0, 0
  la32 t0, ext_bad
  opl jalr ra, 0(t0)
  chk s11, 1
  chk t3, CAUSE_INSTR_ACCESS
  chka t4, ext_bad
  chka gp, ext_bad
  chk a0, 0

  /* The next line still refills and runs */
  la32 t0, ext_good
  opl jalr ra, 0(t0)
  chk a0, 5

  /* Fetch from the device's error region faults the same way */
  li32 t0, ERROR_REGION
  opl jalr ra, 0(t0)
  chk s11, 2
  chk t3, CAUSE_INSTR_ACCESS
  li32 t1, ERROR_REGION
  chkr t4, t1
  chkr gp, t1

  /* A second call into the failing line faults again */
  la32 t0, ext_bad
  opl jalr ra, 0(t0)
  chk s11, 3
  chk a0, 5

  test_pass

  /* Record the trap and return to the caller */
  bundle
ext_trap:
  last
  csrr t3, mcause
  endb
  opl csrr t4, mepc
  opl csrr gp, mtval
  op1 addi s11, s11, 1
  opl csrw mepc, ra
  opl mret

  .section .devtext, "ax"
  .balign 64
  .globl ext_bad
ext_bad:
  op1 addi a0, x0, 9
  opl ret

  .balign 64
ext_good:
  op1 addi a0, x0, 5
  opl ret
