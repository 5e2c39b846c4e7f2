/* An uncorrectable DTCM read costs exactly one replay, then faults or commits */

#include "safety.inc"

  .data
  .balign 16
cells:
  .word 0x11111111
  .word 0x22222222
  .word 0x33333333

  /* The testbench upsets the row address of the first load of this word */
  .balign 4096
  .globl upset_word
upset_word:
  .word 0x5eed1234
  .word 0x0badcafe

  /* Keep every other word of the program out of the upset word's row in all banks */
  .balign 32

  .text
  .globl test_main
test_main:
  trap_record_install
  la32 s0, cells
  la32 s1, upset_word
  safety_base
  safety_chk CNT_REPLAY, 0

  /* A wrong-row read replays once and commits the right word without a fault */
  bundle
  lw a2, 0(s1)
  endb
  chk a2, 0x5eed1234
  chk s11, 0
  safety_chk CNT_REPLAY, 1
  safety_chk CNT_DTCM_UNCORR, 0

  /* The word at 0x00100004 holds two flipped bits. Its load replays once and then faults. */
  op1 addi a3, x0, 0x55
  bundle
.Lload:
  lw a3, 4(s0)
  endb
  chk_trap 1, CAUSE_LOAD_ACCESS, .Lload, 0x00100004
  chk a3, 0x55
  safety_chk CNT_REPLAY, 2
  safety_chk CNT_DTCM_UNCORR, 1

  /*
   * The same load again, in a bundle that splits in mandatory mode where it has the slots. The
   * handler returns past the load, so the rest of the bundle runs after the trap.
   */
  bundle
.Lload2:
  lw a3, 4(s0)
#if NUM_SLOTS == 8
  slot HALF_SLOT
  addi a5, x0, 3
#endif
  endb
  chk_trap 2, CAUSE_LOAD_ACCESS, .Lload2, 0x00100004
  chk a3, 0x55
#if NUM_SLOTS == 8
  chk a5, 3
#endif
  safety_chk CNT_REPLAY, 3
  safety_chk CNT_DTCM_UNCORR, 2

  /* Its neighbours read clean and cost no replay */
  op1 lw a4, 8(s0)
  chk a4, 0x33333333
  safety_chk CNT_REPLAY, 3
  test_pass

  trap_record_handler
