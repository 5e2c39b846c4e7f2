/* A REMU in the first group ahead of an I-cache miss */

#define WAIT_OP slot DIVIDE_SLOT; remu x6, x8, x9
#define WAIT_RESULT 6
#include "refill_wait.inc"
