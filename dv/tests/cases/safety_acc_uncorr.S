/* Machine check on an uncorrectable accumulator, then a core reset */

#include "safety.inc"

#define CAUSE_MACHINE_CHECK 24
#define SYNDROME_MACHINE_CHECK (SYNDROME_VALID | 5)

  .data
  .balign 16
boot_count:
  .word 0

  .text
  .globl test_main
test_main:
  safety_base
  trap_record_install

  /* Count the run, and let the count drain long before the reset */
  la32 s0, boot_count
  op1 lw s1, 0(s0)
  opl bne s1, x0, .Lafter_reset
  op1 addi s1, x0, 1
  op1 sw s1, 0(s0)
  opl fence

  /*
   * Writing the mark to acc1 arms the testbench, which flips two stored bits a
   * cycle after the write. The read waits until acc1 has left the bypass, because
   * a bypassed operand carries no error flag.
   */
  li32 a2, 0x5afe0004
  op1 accwr acc1, a2, a2
  .rept 12
  op1 addi x0, x0, 0
  .endr
  op1 addi a1, x0, 3
  .globl acheck_site
acheck_site:
  op1 mac acc1, a1, a1
  chk_trap 1, CAUSE_MACHINE_CHECK, acheck_site, 0

  /* A fresh write leaves acc1 clean, and the error counts as an accumulator error */
  op1 accclr acc1
  safety_settle
  safety_chk CNT_ACC_UNCORR, 1
  safety_chk CNT_GPR_UNCORR, 0
  safety_chk CNT_REPLAY, 0
  safety_chk SAFE_FIRST, SYNDROME_MACHINE_CHECK
  op1 lw a1, SAFE_FIRST_PC(s9)
  chka a1, acheck_site
  safety_chk SAFE_LAST, SYNDROME_MACHINE_CHECK
  op1 accrdl a3, acc1
  chk a3, 0

  /* Wait for the core reset, and fail a run that is not reset */
  .globl acheck_checked
acheck_checked:
  li32 s6, 4000
.Lwait:
  op1 addi s6, s6, -1
  opl bne s6, x0, .Lwait
  op1 addi t5, x0, 100
  opl j test_fail

  /* The core reset cleared the counters and the syndromes */
.Lafter_reset:
  safety_chk CNT_ACC_UNCORR, 0
  safety_chk SAFE_FIRST, 0
  chk s1, 1
  test_pass

  trap_record_handler
