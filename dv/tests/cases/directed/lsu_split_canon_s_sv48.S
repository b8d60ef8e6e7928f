/*
 * Runs on the core testbench only: Spike traps every misaligned access.
 * Split accesses across the canonical boundaries, in S-mode under Sv48
 * (lsu_split_canon.h).
 */
#define SPLIT_PRIV PRV_S
#define SPLIT_SV48 1
#include "lsu_split_canon.h"
