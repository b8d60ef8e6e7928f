/*
 * Runs on the core testbench only: Spike traps every misaligned access.
 * Split accesses across the canonical boundaries, in S-mode under Sv39
 * (lsu_split_canon.h).
 */
#define SPLIT_PRIV PRV_S
#define SPLIT_SV48 0
#include "lsu_split_canon.h"
