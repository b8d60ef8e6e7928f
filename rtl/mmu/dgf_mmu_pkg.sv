package dgf_mmu_pkg;
  import dgf_pkg::*;

  localparam int unsigned PAGE_W = PADDR_W - PAGE_OFFSET_W;
  // a bound one past the last page, above every physical page
  localparam int unsigned BOUND_W = PAGE_W + 1;
  localparam int unsigned LEVEL_BITS = 9;
  localparam int unsigned PTE_PPN_W = 44;

  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } pmp_mode_e;

  // one pmp entry, decoded to page numbers
  typedef struct packed {
    pmp_mode_e          mode;
    logic               lock;
    logic               r;
    logic               w;
    logic               x;
    logic [BOUND_W-1:0] top;
    logic               nonempty;
    logic [PAGE_W-1:0]  napot_base;
    logic [PAGE_W-1:0]  napot_mask;
    logic               napot_reachable;
  } pmp_rule_t;

  // pages covered by a region of a level, less one
  function automatic logic [PAGE_W-1:0] level_mask(logic [1:0] level);
    logic [PAGE_W-1:0] mask;
    mask = '0;
    for (int l = 1; l < 4; l++) begin
      if (level >= 2'(l)) begin
        mask[(l-1)*LEVEL_BITS+:LEVEL_BITS] = '1;
      end
    end
    return mask;
  endfunction

endpackage
