/* I-cache parity error, invalidated, refetched and counted */

#include "safety.inc"

#define ROUNDS 6

  .text
  .globl test_main
test_main:
  safety_base
  op1 addi s4, x0, ROUNDS
  op1 addi s5, x0, 0

  /*
   * The first call refills the line. The testbench flips a parity bit of its
   * first entry once the call has returned, so the next call finds the error.
   */
.Lcall:
  la32 t0, parity_line
  opl jalr ra, 0(t0)
  .globl parity_returned
parity_returned:
  op1 addi s4, s4, -1
  opl bne s4, x0, .Lcall
  chk s5, ROUNDS * 3

  /* One check invalidated the way, with no replay and no syndrome */
  safety_settle
  safety_chk CNT_ICACHE_PARITY, 1
  safety_chk CNT_REPLAY, 0
  safety_chk SAFE_FIRST, 0
  test_pass

  .section .devtext, "ax"
  .balign 0x2000
parity_line:
  op1 addi s5, s5, 1
  op1 addi s5, s5, 2
  opl ret
