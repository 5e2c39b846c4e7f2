/* Refills in flight at each core reset */

#include "reset_refill.inc"
