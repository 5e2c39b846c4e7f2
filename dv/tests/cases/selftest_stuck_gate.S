/* Control compare of pair 0 in the commit gate stuck at 0, found by the self-test */

#include "selftest.inc"

  .text
  .globl test_main
test_main:
  selftest_expect_failure 20000
  test_pass
