/* A MAC in the second group of a bundle entered at slot 1 after a rule-1 trap */

#include "bundle.h"

  .text
  .globl test_main
test_main:
  trap_record_install
  li32 x5, 10
  li32 x6, 0x66
  li32 x7, 0x77
  li32 x8, 5
  op1 accclr acc0

  /* Slot 2 reads the x7 of slot 5 and traps, and the return runs slot 5 */
  bundle
  addi x5, x5, 1
  slot 2
illegal_reader:
.Lreader_site:
  add x6, x7, x8
  slot 5
  addi x7, x0, 3
  endb
  chk_trap 1, CAUSE_ILLEGAL, .Lreader_site, 0x00838333
  chk x5, 11
  chk x6, 0x66
  chk x7, 3

  op1 addi x0, x0, 0
  op1 addi x0, x0, 0
  op1 addi x0, x0, 0
  op1 addi x0, x0, 0
  op1 addi x0, x0, 0

  /* Two MACs into acc0, so slot 0 traps and the slot-4 MAC runs alone in the second group */
  bundle
illegal_mac_pair:
.Lmac_site:
  mac acc0, x5, x6
  slot 4
  mac acc0, x7, x8
  endb
  chk_trap 2, CAUSE_ILLEGAL, .Lmac_site, 0x0030a02b
  op1 accrdl a3, acc0
  chk a3, 15
  test_pass

  trap_record_handler
