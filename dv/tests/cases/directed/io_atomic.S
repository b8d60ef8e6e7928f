/*
 * Runs on the core testbench only: the ordering device does not exist in
 * Spike. LR, SC and AMOs to I/O in bare M-mode (io_atomic.h).
 */
#define IO_LEVELS 0
#include "io_atomic.h"
