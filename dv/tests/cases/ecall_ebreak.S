/* ECALL and EBREAK traps and the trap status bits */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  trap_record_install
  li32 s3, 0x1888

  /* ECALL that is not the test end, with work in the earlier slots */
  op1 addi a7, x0, 0
  bundle
  addi s6, x0, 1
  last
.Lecall_site:
  ecall
  endb
  chk s11, 1
  chk t3, CAUSE_ECALL_M
  chka t4, .Lecall_site
  chk gp, 0
  chk s6, 1

  /* EBREAK */
  bundle
  addi s6, x0, 2
  last
.Lebreak_site:
  ebreak
  endb
  chk s11, 2
  chk t3, CAUSE_BREAKPOINT
  chka t4, .Lebreak_site
  chk gp, 0
  chk s6, 2

  /*
   * MIE moves to MPIE on the trap and back on MRET, and a trap from machine
   * mode leaves MPP at 3. MPP after MRET is checked by priv_modes.
   */
  li32 s4, 0x0088
  opl csrsi mstatus, 8
  opl ecall
  chk s11, 3
  op1 and a3, s8, s3
  chk a3, 0x1880
  opl csrr a4, mstatus
  op1 and a3, a4, s4
  chk a3, 0x0088
  opl csrci mstatus, 8
  opl ebreak
  chk s11, 4
  op1 and a3, s8, s3
  chk a3, 0x1800
  opl csrr a4, mstatus
  op1 and a3, a4, s4
  chk a3, 0x0080

  /* Back-to-back traps */
  opl ecall
  opl ebreak
  opl ecall
  chk s11, 7
  chk t3, CAUSE_ECALL_M

  test_pass

  trap_record_handler
