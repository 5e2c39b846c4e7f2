/* Result comparator of pair 0 stuck at 0, found by the self-test */

#include "selftest.inc"

  .text
  .globl test_main
test_main:
  selftest_expect_failure 20000
  test_pass
