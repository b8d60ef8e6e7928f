package dgf_fetch_pkg;
  import dgf_pkg::*;

  // block addresses count 32-byte blocks
  localparam int BLOCK_W = VADDR_W - FETCH_OFFSET_W;
  localparam int OFFSET_W = FETCH_OFFSET_W - 1;
  localparam int TARGET_W = VADDR_W - 1;

  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [TARGET_W-1:0] target_t;

  // btb: 128 sets of four 64-bit ways
  localparam int BTB_SETS = 128;
  localparam int BTB_SET_W = 7;
  localparam int BTB_WAYS = 4;
  localparam int BTB_WAY_W = 64;
  localparam int BTB_TAG_W = 8;
  localparam int SHORT_W = 12;
  localparam int BTB_SLOTS = 2 * BTB_WAYS;

  typedef enum logic [2:0] {
    KIND_COND          = 3'd0,
    KIND_JUMP          = 3'd1,
    KIND_CALL          = 3'd2,
    KIND_RETURN        = 3'd3,
    KIND_INDIRECT      = 3'd4,
    KIND_INDIRECT_CALL = 3'd5
  } kind_e;

  // one branch as the btb describes it
  typedef struct packed {
    logic    valid;
    offset_t offset;
    kind_e   kind;
    target_t target;
  } btb_branch_t;

  // a way holds one long entry or two short entries of the same block. A long entry is valid by
  // its format alone, and the top payload bit marks the way's entry at offset 15 as a branch that
  // ends in the next block.
  localparam int STRADDLE_BIT = 54;

  typedef struct packed {
    logic                 long_format;
    logic [BTB_TAG_W-1:0] tag;
    logic [54:0]          payload;
  } btb_way_t;

  typedef struct packed {
    logic               valid;
    offset_t            offset;
    kind_e              kind;
    logic [SHORT_W-1:0] delta;
  } btb_short_t;

  // direction predictor: bimodal base and four tagged tables
  localparam int TABLES = 4;
  localparam int BIMODAL_SETS = 512;
  localparam int BIMODAL_SET_W = 9;
  localparam int TAGGED_SETS = 256;
  localparam int TAGGED_SET_W = 8;
  localparam int TAGGED_TAG_W = 8;
  localparam int HIST_W = 32;
  localparam int SLOTS = FETCH_HALFWORDS;

  typedef logic [HIST_W-1:0] hist_t;
  typedef logic [SLOTS-1:0][1:0] bimodal_row_t;

  typedef struct packed {
    logic [TAGGED_TAG_W-1:0] tag;
    logic                    useful;
    logic [SLOTS-1:0][2:0]   counter;
  } tagged_row_t;

  // indirect targets
  localparam int INDIRECT_SETS = 128;
  localparam int INDIRECT_SET_W = 7;
  localparam int INDIRECT_TAG_W = 8;

  typedef struct packed {
    logic [INDIRECT_TAG_W-1:0] tag;
    target_t                   target;
  } indirect_entry_t;

  // branch-free filter: region registers of 1 KiB, and entries naming a region and a block in it
  localparam int FILTER_REGIONS = 2;
  localparam int FILTER_ENTRIES = 16;
  localparam int FILTER_BLOCK_W = 5;
  localparam int FILTER_REGION_W = BLOCK_W - FILTER_BLOCK_W;

  // micro-btb: fully associative, partial tags
  localparam int UBTB_ENTRIES = 32;
  localparam int UBTB_INDEX_W = 5;
  localparam int UBTB_TAG_W = 16;

  typedef logic [UBTB_TAG_W-1:0] tag_t;

  typedef struct packed {
    tag_t    tag;
    offset_t exit;
    target_t target;
  } ubtb_entry_t;

  // array addresses of one lookup
  typedef struct packed {
    logic [BTB_SET_W-1:0]                btb_set;
    logic [BTB_TAG_W-1:0]                btb_tag;
    logic [BIMODAL_SET_W-1:0]            bimodal_set;
    logic [TABLES-1:0][TAGGED_SET_W-1:0] tagged_set;
    logic [TABLES-1:0][TAGGED_TAG_W-1:0] tagged_tag;
    logic [INDIRECT_SET_W-1:0]           indirect_set;
    logic [INDIRECT_TAG_W-1:0]           indirect_tag;
  } lookup_t;

  // one update of the predictor arrays, from a committed branch record or a decode redirect
  typedef struct packed {
    logic    from_decode;
    logic    remove;
    block_t  block;
    offset_t offset;
    logic    straddle;
    kind_e   kind;
    logic    taken;
    target_t target;
    hist_t   hist;
  } train_t;

  // branch record payload
  typedef struct packed {
    block_t               block;
    offset_t              offset;
    logic                 straddle;
    logic                 jalr;
    logic                 call;
    logic                 ret;
    hist_t                hist;
    logic [RAS_IDX_W-1:0] ras_pointer;
    target_t              ras_top;
  } record_t;

  // a branch candidate of the block in p1
  typedef struct packed {
    logic    valid;
    offset_t offset;
    kind_e   kind;
    target_t target;
  } candidate_t;

  // fetch-target queue
  localparam int FTQ_POINTER_W = FTQ_IDX_W + 1;

  typedef logic [FTQ_POINTER_W-1:0] ftq_pointer_t;

  // the prediction half of an entry, written in p2
  typedef struct packed {
    logic                 taken;
    logic                 settled;
    offset_t              offset;
    target_t              target;
    hist_t                hist;
    logic [RAS_IDX_W-1:0] ras_pointer;
    target_t              ras_top;
  } ftq_prediction_t;

  typedef struct packed {
    logic                 pc_invalid;
    target_t              pc;
    logic                 pred_valid;
    logic                 pred_taken;
    logic                 pred_settled;
    offset_t              pred_offset;
    target_t              pred_target;
    hist_t                hist;
    logic [RAS_IDX_W-1:0] ras_pointer;
    target_t              ras_top;
  } ftq_entry_t;

  // hashes and format helpers read only part of their arguments
  /* verilator lint_off UNUSEDSIGNAL */

  // history lengths grow geometrically
  function automatic int history_length(int table_index);
    case (table_index)
      0: return 4;
      1: return 8;
      2: return 16;
      default: return 32;
    endcase
  endfunction

  function automatic logic [7:0] fold8(hist_t hist, int length);
    logic [7:0] folded;
    folded = '0;
    for (int b = 0; b < HIST_W; b++) begin
      if (b < length) folded[b%8] = folded[b%8] ^ hist[b];
    end
    return folded;
  endfunction

  function automatic lookup_t lookup_of(block_t block, hist_t hist, logic use_history);
    lookup_t lookup;
    hist_t h;
    logic [7:0] folded;
    h = use_history ? hist : '0;
    lookup.btb_set = block[BTB_SET_W-1:0];
    lookup.btb_tag = block[BTB_SET_W+:BTB_TAG_W];
    lookup.bimodal_set = block[BIMODAL_SET_W-1:0];
    for (int t = 0; t < TABLES; t++) begin
      folded = fold8(h, history_length(t));
      lookup.tagged_set[t] = block[7:0] ^ block[15:8] ^ folded;
      lookup.tagged_tag[t] = block[7:0] ^ {folded[6:0], folded[7]} ^ 8'(t * 37);
    end
    folded = fold8(h, 16);
    lookup.indirect_set = block[6:0] ^ block[13:7] ^ folded[6:0];
    lookup.indirect_tag = block[14:7] ^ h[7:0];
    return lookup;
  endfunction

  // two bits of path history per taken transfer
  function automatic hist_t push_history(hist_t hist, target_t from, target_t to);
    logic [1:0] bits;
    bits = {from[1] ^ to[2] ^ to[4], from[0] ^ to[1] ^ to[3]};
    return {hist[HIST_W-3:0], bits};
  endfunction

  // btb entry formats
  function automatic btb_branch_t long_entry(btb_way_t way);
    btb_branch_t branch;
    branch = btb_branch_t'(way.payload);
    branch.valid = way.long_format;
    return branch;
  endfunction

  function automatic btb_short_t short_entry(btb_way_t way, int slot);
    btb_short_t entry;
    entry = btb_short_t'(way.payload[slot*20+:20]);
    entry.valid = entry.valid && !way.long_format;
    return entry;
  endfunction

  // target of a short entry, relative to the halfword that ends the branch
  function automatic target_t short_target(block_t block, offset_t offset,
                                           logic [SHORT_W-1:0] delta);
    target_t base;
    base = {block, offset};
    return base + {{(TARGET_W - SHORT_W) {delta[SHORT_W-1]}}, delta};
  endfunction

  // The same target from a 12-bit add. The bits above come from the block as is, or plus or minus
  // one, which are formed ahead of the array read.
  localparam int SHORT_HIGH_W = TARGET_W - SHORT_W;

  typedef logic [SHORT_HIGH_W-1:0] short_high_t;

  function automatic target_t short_target_split(block_t block, short_high_t high_up,
                                                 short_high_t high_down, offset_t offset,
                                                 logic [SHORT_W-1:0] delta);
    logic [SHORT_W:0] low;
    short_high_t high;
    low = {1'b0, block[SHORT_W-OFFSET_W-1:0], offset} + {1'b0, delta};
    if (low[SHORT_W] && !delta[SHORT_W-1]) high = high_up;
    else if (!low[SHORT_W] && delta[SHORT_W-1]) high = high_down;
    else high = block[BLOCK_W-1:SHORT_W-OFFSET_W];
    return {high, low[SHORT_W-1:0]};
  endfunction

  function automatic logic short_reach(block_t block, offset_t offset, target_t target);
    target_t difference;
    difference = target - {block, offset};
    return (difference[TARGET_W-1:SHORT_W-1] == '0) || (difference[TARGET_W-1:SHORT_W-1] == '1);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
