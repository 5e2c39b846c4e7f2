/* A misaligned load ahead of an I-cache miss, in a bundle that D lets issue whole */

#define SADD_SOURCE x9
#define SADD_RESULT 0x7ff00025
#include "refill_misaligned.inc"
