/* Device traffic in flight at each core reset */

#include "reset_device.inc"
