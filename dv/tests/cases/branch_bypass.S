/* Branch, JALR and address operands taken from the bypass at distances 1 to 4 */

#include "bundle.h"

/* Second multiply slot, which starts the second group of a split bundle in paired builds */
#if NUM_SLOTS == 4
#define MUL_HIGH 1
#else
#define MUL_HIGH HALF_SLOT
#endif

  .data
  .balign 16
values:
  .word 17, 0, 0, 0
pointers:
  .word values, values + 4, values + 8, values + 12
targets:
  .word .Ljump_load1, .Ljump_load2, .Ljump_load3, .Ljump_load4

  /* Fill distance-1 bundles that touch none of the registers under test */
  .macro spacer distance
  .rept \distance - 1
  op1 addi a6, a6, 1
  .endr
  .endm

  .text
  .globl test_main
test_main:
  la32 s0, values
  la32 s1, pointers
  la32 s2, targets
  li32 a1, 1000
  li32 a2, 7
  op1 addi s4, x0, 0

  /* Branch operands from an ALU, a load and a multiply, taken and not taken */
  .irp distance, 1, 2, 3, 4
  op1 addi t0, x0, 17
  spacer \distance
  opl bne t0, x0, 1f
  op1 addi s4, s4, 1
1:
  op1 lw t0, 0(s0)
  spacer \distance
  bundle
  last
  beq t0, x0, 2f
  endb
  op1 addi s4, s4, 2
2:
  op1 mul t1, a2, a2
  spacer \distance
  bundle
  last
  blt t1, a1, 3f
  endb
  op1 addi s4, s4, 4
3:
  .endr
  chk s4, 8

  /* JALR targets from auipc, from a load and behind a divide */
  .irp distance, 1, 2, 3, 4
  op1 auipc t2, 0
  spacer \distance
  opl jalr x0, ((\distance + 2) * BUNDLE_BYTES)(t2)
  op1 addi s4, s4, 100
  op1 lw t3, 4 * (\distance - 1)(s2)
  spacer \distance
  opl jalr x0, 0(t3)
  op1 addi s4, s4, 100
.Ljump_load\distance:
  .endr
  chk s4, 8

  /* A branch on a quotient, and a mispredict right behind the divide */
  .irp distance, 1, 2, 3
  bundle
  div t4, a1, a2
  slot MUL_HIGH
  addi t5, x0, \distance
  endb
  spacer \distance
  bundle
  last
  bne t4, x0, 4f
  endb
  op1 addi s4, s4, 1000
4:
  bundle
  div t4, a1, a2
  slot MUL_HIGH
  addi t6, t5, 1
  endb
  opl bge t6, t5, 5f
  op1 addi s4, s4, 1000
5:
  .endr
  chk s4, 8
  chk t4, 142

  /* Loads feeding a load address and a store address */
  .irp distance, 1, 2, 3, 4
  op1 lw t0, 4 * (\distance - 1)(s1)
  spacer \distance
  op1 sw a2, 0(t0)
  op1 lw t0, 4 * (\distance - 1)(s1)
  spacer \distance
  op1 lw t1, 0(t0)
  chk t1, 7
  .endr

  /* A loop whose exit branch reads a load two bundles ahead */
  op1 addi s5, x0, 4
  op1 sw s5, 4(s0)
.Lcount:
  op1 lw s6, 4(s0)
  op1 addi s6, s6, -1
  op1 sw s6, 4(s0)
  opl bne s6, x0, .Lcount
  chk s6, 0
  test_pass
