/*
 * Runs on the core testbench only: Spike traps every misaligned access.
 * Split accesses into and out of pages without permission, in S-mode
 * under Sv48 (lsu_split_perm.h).
 */
#define SPLIT_PRIV PRV_S
#define SPLIT_SV48 1
#include "lsu_split_perm.h"
