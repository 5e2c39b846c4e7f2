/* Memory slot of the paired 2-slot build */

#include "bundle.h"

#define W_LW_S7_S0_4 0x00442b83
#define W_SW_A1_S0_8 0x00b42423

  .data
  .balign 16
cells:
  .word 0x11111111
  .word 0x22222222
  .word 0x33333333

  .text
  .globl test_main
test_main:
  trap_record_install
  la32 s0, cells
  li32 a1, 0x5a5a5a5a

  /* Slot 0 reaches memory beside an ALU operation in slot 1 */
  bundle
  sw a1, 0(s0)
  addi a2, x0, 9
  endb
  bundle
  lw a3, 0(s0)
  addi a4, a2, 1
  endb
  chk a3, 0x5a5a5a5a
  chk a4, 10

  /* Slot 1 is a shadow slot here, so a load or store there is illegal */
  op1 addi s7, x0, 0x77
  bundle
  addi a5, x0, 1
illegal_load_slot1:
  .word W_LW_S7_S0_4
  endb
  chk s11, 1
  chk t3, CAUSE_ILLEGAL
  chka t4, illegal_load_slot1
  chk gp, W_LW_S7_S0_4
  chk s7, 0x77
  chk a5, 1
  bundle
  addi a5, x0, 2
illegal_store_slot1:
  .word W_SW_A1_S0_8
  endb
  chk s11, 2
  chka t4, illegal_store_slot1
  chk gp, W_SW_A1_S0_8
  op1 lw a3, 8(s0)
  chk a3, 0x33333333

  test_pass

  trap_record_handler
