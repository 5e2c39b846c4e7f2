/* A device load in the first group ahead of an I-cache miss, device latency 1 */

#define WAIT_OP lw x6, 0(x2)
#define WAIT_RESULT 0xda5ada5a
#include "refill_wait.inc"
