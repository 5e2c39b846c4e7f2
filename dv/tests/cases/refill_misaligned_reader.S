/*
 * A misaligned load ahead of an I-cache miss, whose slot 2 reads the x6 of slot 0. D raises
 * rule 1 on slot 2, which holds the refill, and the resume at slot 1 leaves slot 0 out.
 */

#define SADD_SOURCE x6
#define SADD_RESULT 0x7ff00003
#include "refill_misaligned.inc"
