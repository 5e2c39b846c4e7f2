/* Phase-table writes from the core through the local register window, ordered by FENCE */

#include "bundle.h"

  .macro busy_bundle
  bundle
  .irp reg, s2, s3, s4, s5, s6, s7, s8, s9
  .if (. - .Lbundle_start) < BUNDLE_BYTES
  addi \reg, \reg, 1
  .endif
  .endr
  endb
  .endm

  /* Write entry 0 with the mode in a3, clearing its valid bit first */
  .macro set_entry
  op1 sw x0, 0x408(s0)
  op1 sw a1, 0x400(s0)
  op1 sw a2, 0x404(s0)
  op1 sw a3, 0x408(s0)
  opl fence
  .endm

  .text
  .globl test_main
test_main:
  li32 s0, LRW_BASE
  la32 a1, .Lwindow_start
  la32 a2, .Lwindow_end
  op1 addi s1, x0, 2

  /* Off on the first pass */
  op1 addi a3, x0, 1
  set_entry

  /* Read the entry and the build back */
  op1 lw a4, 0x400(s0)
  chkr a4, a1
  op1 lw a4, 0x404(s0)
  chkr a4, a2
  op1 lw a4, 0x408(s0)
  chk a4, 1
  op1 lw a4, 0x004(s0)
  op1 andi a4, a4, 15
  chk a4, NUM_SLOTS

.Lwindow_start:
  busy_bundle
  busy_bundle
  busy_bundle
.Lwindow_end:
  op1 addi s1, s1, -1

  /* Mandatory on the second pass */
  op1 addi a3, x0, 5
  bundle
  addi a4, x0, 0
  last
  beq s1, x0, .Ldone
  endb
  set_entry
  op1 lw a4, 0x408(s0)
  chk a4, 5
  opl j .Lwindow_start

.Ldone:
  chk s2, 6
  test_pass
