/*
 * Runs on the core testbench only: the ordering device does not exist in
 * Spike. LR, SC and AMOs to I/O in S-mode under Sv48, through leaves that
 * map I/O pages (io_atomic.h).
 */
#define IO_LEVELS 4
#include "io_atomic.h"
