#define LEVELS 4
#define CODE_SWEEP 1
#include "dgf_test.h"
#include "vm_progress.h"
