/* EPC bit 2 in the commit gate stuck at 1, found by the self-test */

#include "selftest.inc"

  .text
  .globl test_main
test_main:
  selftest_expect_failure 200000
  test_pass
