/* Memory exceptions in slot 1 */

#define MEM_SLOT 1
#include "exc_mem.inc"
