/* Refills in flight at each bus reset */

#include "reset_refill.inc"
