/* Debug halts and steps that meet withheld groups */

#include "bundle.h"
#include "mismatch.inc"

#define ITERATIONS 800

  .text
  .globl test_main
  .globl dbg_mark
test_main:
  trap_record_install
  mismatch_loop ITERATIONS, dbg_mark
#if NUM_SLOTS >= 4
  chk s0, ITERATIONS
#endif
  chk s11, 0
  test_pass

  trap_record_handler
