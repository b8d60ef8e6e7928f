module dgf_dcache_lookup
  import dgf_pkg::*;
  import dgf_dcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // whichever access read the tags last cycle
    input  tag_owner_e                 owner_q,
    input  logic                       load_valid,
    input  logic                       load_kill,
    input  dc_tag_t                    load_tag,
    input  logic                       pipe_valid,
    input  dc_tag_t                    pipe_tag,
    input  dc_tag_t                    near_tag,
    input  dc_set_t                    set,
    input  dc_tag_entry_t [DcWays-1:0] tag_rdata,
    input  logic          [DcWays-1:0] dirty,
    output logic                       lookup_load,
    output logic                       lookup_pipe,
    output logic                       lookup_prefetch,
    output line_addr_t                 lookup_line,

    // miss registers, the held reservation and the eviction, which keep their ways
    input mshr_state_e [DC_MSHRS-1:0] mshr_state,
    input line_addr_t  [DC_MSHRS-1:0] mshr_line,
    input dc_way_t     [DC_MSHRS-1:0] mshr_way,
    input logic        [DC_MSHRS-1:0] mshr_prefetch,
    input logic                       hold_valid,
    input dc_set_t                    hold_set,
    input dc_way_t                    hold_way,
    input logic                       evict_busy,
    input dc_set_t                    evict_set,
    input dc_way_t                    evict_way,
    input dc_way_t                    victim_pointer,

    // outcome
    output logic     lookup_hit,
    output dc_way_t  hit_way,
    output logic     lookup_match,
    output mshr_id_t match_id,
    output logic     match_filling,
    output mshr_id_t free_id,
    output logic     allocate,
    output dc_way_t  victim_way
);

  logic lookup_valid;
  dc_tag_t lookup_tag;
  logic [DcWays-1:0] hit_vector;
  logic [DcWays-1:0] stale_vector;
  logic [DcWays-1:0] reserved;
  logic [DcWays-1:0] tag_valid;
  logic [DC_MSHRS-1:0] match_vector;
  logic [DC_MSHRS-1:0] free_vector;
  logic any_free;
  logic victim_ok;
  logic prefetch_room;

  // the source is known from the last cycle's port owner; a kill only gates the result late
  assign lookup_load = (owner_q == TAG_LOAD) && load_valid && !load_kill;
  assign lookup_pipe = (owner_q == TAG_PIPE) && pipe_valid;
  assign lookup_prefetch = (owner_q == TAG_PREFETCH);
  assign lookup_valid = lookup_load || lookup_pipe || lookup_prefetch;
  assign lookup_tag = (owner_q == TAG_LOAD) ? load_tag :
      (owner_q == TAG_PREFETCH) ? near_tag : pipe_tag;
  assign lookup_line = {lookup_tag, set};

  always_comb begin
    for (int w = 0; w < DcWays; w++) begin
      tag_valid[w] = tag_rdata[w].valid;
      // a way promised to a fill holds no line a lookup may use
      hit_vector[w] = tag_rdata[w].valid && (tag_rdata[w].tag == lookup_tag) && !reserved[w];
      // a dirty victim of this line not yet written back
      stale_vector[w] = tag_rdata[w].valid && reserved[w] && dirty[w] &&
          (tag_rdata[w].tag == lookup_tag);
    end
  end

  assign lookup_hit = |hit_vector;

  always_comb begin
    hit_way = '0;
    for (int w = DcWays - 1; w >= 0; w--) begin
      if (hit_vector[w]) hit_way = dc_way_t'(w);
    end
  end

  // miss registers
  always_comb begin
    for (int m = 0; m < DC_MSHRS; m++) begin
      match_vector[m] = (mshr_state[m] != MSHR_FREE) && (mshr_state[m] != MSHR_HOLD) &&
          (mshr_line[m] == lookup_line);
      free_vector[m] = (mshr_state[m] == MSHR_FREE);
    end
  end

  assign lookup_match = |match_vector;
  assign any_free = |free_vector;

  always_comb begin
    match_id = '0;
    free_id  = '0;
    for (int m = DC_MSHRS - 1; m >= 0; m--) begin
      if (match_vector[m]) match_id = mshr_id_t'(m);
      if (free_vector[m]) free_id = mshr_id_t'(m);
    end
  end

  assign match_filling = (mshr_state[match_id] == MSHR_FILL);

  dgf_dcache_victim victim (
      .set        (set),
      .valid      (tag_valid),
      .mshr_state (mshr_state),
      .mshr_line  (mshr_line),
      .mshr_way   (mshr_way),
      .hold_valid (hold_valid),
      .hold_set   (hold_set),
      .hold_way   (hold_way),
      .evict_valid(evict_busy),
      .evict_set  (evict_set),
      .evict_way  (evict_way),
      .pointer    (victim_pointer),
      .victim_ok  (victim_ok),
      .victim_way (victim_way),
      .reserved   (reserved)
  );

  // near prefetches hold at most a few of the mshrs, and are dropped rather than queued
  assign prefetch_room = ($countones(mshr_prefetch & ~free_vector) < PfNearMshrs);

  // the first load that finds no way or miss register is recorded, and no other line allocates
  // until its line does, so younger misses of a crowded set cannot keep taking the ways. the
  // record ages out in case the load was flushed
  logic starve_valid;
  line_addr_t starve_line;
  logic [StarveHoldWidth-1:0] starve_age;
  logic starved_load;
  logic starve_ok;

  assign starve_ok = !starve_valid || (lookup_line == starve_line);
  assign allocate = lookup_valid && !lookup_hit && !lookup_match && !(|stale_vector) &&
      any_free && victim_ok && (!lookup_prefetch || prefetch_room) && starve_ok;
  assign starved_load = lookup_load && !lookup_hit && !lookup_match && !(|stale_vector) &&
      !(any_free && victim_ok);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      starve_valid <= 1'b0;
      starve_age   <= '0;
    end else if (starve_valid) begin
      starve_age <= starve_age - 1'b1;
      if ((allocate && (lookup_line == starve_line)) || (starve_age == '0)) begin
        starve_valid <= 1'b0;
      end
    end else if (starved_load) begin
      starve_valid <= 1'b1;
      starve_age   <= StarveHoldWidth'(StarveHold);
    end
  end

  always_ff @(posedge clk) begin
    if (!starve_valid) starve_line <= lookup_line;
  end

endmodule
