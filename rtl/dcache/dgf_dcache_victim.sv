module dgf_dcache_victim
  import dgf_pkg::*;
  import dgf_dcache_pkg::*;
(
    input  dc_set_t                    set,
    input  logic        [  DcWays-1:0] valid,
    input  mshr_state_e [DC_MSHRS-1:0] mshr_state,
    input  line_addr_t  [DC_MSHRS-1:0] mshr_line,
    input  dc_way_t     [DC_MSHRS-1:0] mshr_way,
    input  logic                       hold_valid,
    input  dc_set_t                    hold_set,
    input  dc_way_t                    hold_way,
    input  logic                       evict_valid,
    input  dc_set_t                    evict_set,
    input  dc_way_t                    evict_way,
    input  dc_way_t                    pointer,
    output logic                       victim_ok,
    output dc_way_t                    victim_way,
    output logic        [  DcWays-1:0] reserved
);

  logic [DcWays-1:0] blocked;
  logic [DcWays-1:0] candidate;
  logic [DcWays-1:0] empty;
  logic [DcWays-1:0] from_pointer;

  // ways already promised to a fill, the held reservation or the line being evicted. a way
  // held after its fill may hit, but is no victim
  always_comb begin
    reserved = '0;
    blocked  = '0;
    for (int m = 0; m < DC_MSHRS; m++) begin
      if ((mshr_state[m] != MSHR_FREE) && (mshr_line[m][PAGE_OFFSET_W-1:LINE_OFFSET_W] == set)) begin
        blocked[mshr_way[m]] = 1'b1;
        if (mshr_state[m] != MSHR_HOLD) reserved[mshr_way[m]] = 1'b1;
      end
    end
    if (hold_valid && (hold_set == set)) begin
      blocked[hold_way] = 1'b1;
    end
    if (evict_valid && (evict_set == set)) begin
      blocked[evict_way] = 1'b1;
    end
  end

  assign candidate = ~blocked;
  assign empty = candidate & ~valid;
  assign victim_ok = |candidate;

  // an empty way first, else the first candidate from the round-robin pointer
  assign from_pointer = DcWays'({candidate, candidate} >> pointer);

  always_comb begin
    victim_way = '0;
    if (|empty) begin
      for (int w = DcWays - 1; w >= 0; w--) begin
        if (empty[w]) victim_way = dc_way_t'(w);
      end
    end else begin
      for (int w = DcWays - 1; w >= 0; w--) begin
        if (from_pointer[w]) victim_way = pointer + dc_way_t'(w);
      end
    end
  end

endmodule
