/* Phase-table writes from the core, each followed by code in the region it changed */

#include "bundle.h"

  .macro region_work acc, step
  bundle
  addi \acc, \acc, \step
  slot HALF_SLOT
  xori t4, s9, \step
  endb
  bundle
  add t5, t4, \acc
  last
  add t6, \acc, t4
  endb
  .endm

  .text
  .globl test_main
test_main:
  bundle
  addi s0, x0, 0
  addi s9, x0, 0x2c
  endb
  op1 lui s8, %hi(LRW_BASE)
  opl jal ra, region_a
  opl jal ra, region_b

  /* Make entry 1 mandatory, then run its region at once */
  op1 addi t3, x0, 0x5
  op1 sw t3, 0x418(s8)
  opl fence
  opl jal ra, region_b

  /* Move entry 0 from 0x2000 to 0x2400 and make it opportunistic */
  op1 sw x0, 0x408(s8)
  li32 t3, 0x2400
  op1 sw t3, 0x400(s8)
  li32 t3, 0x2600
  op1 sw t3, 0x404(s8)
  op1 addi t3, x0, 0x3
  op1 sw t3, 0x408(s8)
  opl fence
  opl jal ra, region_c
  opl jal ra, region_a

  /* Read the entry back through the window */
  op1 lw t3, 0x408(s8)
  chk t3, 3
  op1 lw t3, 0x404(s8)
  chk t3, 0x2600
  chk s0, 9
  test_pass

  /* Off from 0x2000 and 0x2200 in the configuration file, 0x2400 unmapped */
  .balignl 0x1000, NOP_WORD
region_a:
  region_work s0, 1
  opl jalr x0, 0(ra)

  .balignl 0x200, NOP_WORD
region_b:
  region_work s0, 2
  opl jalr x0, 0(ra)

  .balignl 0x200, NOP_WORD
region_c:
  region_work s0, 3
  opl jalr x0, 0(ra)
