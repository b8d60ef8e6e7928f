/*
 * The TLB kernel with one load a page visit, so the loads in flight reach
 * more pages than the DTLB holds, and each DTLB fill may evict the page of
 * an older load that still has to replay.
 */
#define LOADS_PER_PAGE 1
#include "kernels/tlb_pages.c"
