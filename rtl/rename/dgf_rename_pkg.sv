package dgf_rename_pkg;
  import dgf_pkg::*;

  // group, map ports and scoreboard lookups
  localparam int unsigned Width = RENAME_WIDTH;
  localparam int unsigned Sources = 3;
  localparam int unsigned MapReads = 3 * Width + 1;
  localparam int unsigned ThirdPort = 3 * Width;
  localparam int unsigned Lookups = 2 * Width + 1;
  localparam int unsigned ThirdLookup = 2 * Width;

  // free lists and checkpoints
  localparam int unsigned FpWidth = $clog2(FP_PREGS);
  localparam int unsigned IntPointerWidth = $clog2(INT_FREE_DEPTH + 1) + 1;
  localparam int unsigned FpPointerWidth = $clog2(FP_FREE_DEPTH) + 1;
  localparam int unsigned IntCountWidth = $clog2(INT_FREE_DEPTH + 2);
  localparam int unsigned FpCountWidth = $clog2(FP_FREE_DEPTH + 1);
  localparam int unsigned MapWidth = 31 * PREG_W + 32 * FpWidth;
  localparam int unsigned CheckpointWidth = MapWidth + IntPointerWidth + FpPointerWidth;

  typedef logic [1:0] slot_t;

  // a source of the group in R2, fed by an older op of the same group when dep is set
  typedef struct packed {
    preg_t psrc;
    logic  dep;
    slot_t slot;
  } source_t;

  // a macro-op between R1 and R2; sources fed by an older op of the same
  // group wait for that op's register from the free list in R2
  typedef struct packed {
    macro_op_t             m;
    source_t [Sources-2:0] src;
    preg_t                 old_pdst;
    logic                  old_dep;
    slot_t                 old_slot;
    logic                  writes;
    logic                  alloc_int;
    logic                  alloc_fp;
    slot_t                 alloc_rank;
    brmask_t               brmask;
    logic                  brtag_valid;
    brtag_t                brtag;
  } staged_t;

endpackage
