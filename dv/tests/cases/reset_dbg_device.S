/* Device traffic in flight at each debug reset */

#include "reset_device.inc"
