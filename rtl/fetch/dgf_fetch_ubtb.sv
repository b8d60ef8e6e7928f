module dgf_fetch_ubtb
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    // p1 lookup
    input  tag_t    lookup_tag,
    input  offset_t lookup_offset,
    output logic    hit_redirect,
    output offset_t hit_exit,
    output target_t hit_target,
    // p2 check, loaded as the block moves from p1 to p2
    input  logic    check_load,
    input  logic    check_clear,
    input  offset_t check_exit,
    input  target_t check_target,
    output logic    check_redirected,
    output logic    check_same,
    // p2 training
    input  logic    train_valid,
    input  tag_t    train_tag,
    input  logic    train_taken,
    input  logic    train_holdable
);

  typedef logic [UBTB_ENTRIES-1:0] vector_t;
  typedef logic [UBTB_INDEX_W-1:0] index_t;

  vector_t valid;
  logic [UBTB_ENTRIES-1:0][1:0] counter;
  ubtb_entry_t [UBTB_ENTRIES-1:0] entries;

  function automatic vector_t counter_high(logic [UBTB_ENTRIES-1:0][1:0] counters);
    vector_t high;
    for (int e = 0; e < UBTB_ENTRIES; e++) high[e] = counters[e][1];
    return high;
  endfunction

  // p1 lookup
  vector_t lookup_hits;
  ubtb_entry_t hit_entry;

  always_comb begin
    hit_entry = '0;
    for (int e = 0; e < UBTB_ENTRIES; e++) begin
      lookup_hits[e] = valid[e] && (entries[e].tag == lookup_tag) &&
          (entries[e].exit >= lookup_offset);
      hit_entry = hit_entry | (lookup_hits[e] ? entries[e] : '0);
    end
  end

  // the redirect takes the counters' high bits straight from the hit vector, without the select
  assign hit_redirect = (lookup_hits & counter_high(counter)) != '0;
  assign hit_exit     = hit_entry.exit;
  assign hit_target   = hit_entry.target;

  // p2 copy of the lookup
  vector_t check_hits;
  offset_t check_hit_exit;
  target_t check_hit_target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_redirected <= 1'b0;
      check_hits       <= '0;
    end else if (check_load) begin
      check_redirected <= hit_redirect && !check_clear;
      check_hits       <= check_clear ? '0 : lookup_hits;
    end
  end

  always_ff @(posedge clk) begin
    if (check_load) begin
      check_hit_exit   <= hit_exit;
      check_hit_target <= hit_target;
    end
  end

  assign check_same = (check_hit_exit == check_exit) && (check_hit_target == check_target);

  // p2 training. The tags are compared again with the entries as they are now, which include the
  // write of the cycle before, so no block address is ever allocated twice. When the entry that
  // matches now is not the one that hit in p1, the entry changed in between and is left alone.
  vector_t train_matches;
  logic train_matched;
  logic train_consistent;
  logic increment;
  logic decrement;
  logic invalidate;
  logic allocate;
  index_t victim;
  index_t replace_pointer;
  logic any_invalid;

  always_comb begin
    for (int e = 0; e < UBTB_ENTRIES; e++) begin
      train_matches[e] = valid[e] && (entries[e].tag == train_tag);
    end
    train_matched = train_matches != '0;
    train_consistent = train_matches == check_hits;

    increment  = train_valid && train_matched && train_consistent && train_taken &&
        train_holdable && check_same;
    decrement = train_valid && train_matched && train_consistent && !train_taken;
    invalidate = train_valid && train_matched && train_consistent && train_taken &&
        !(train_holdable && check_same);
    allocate = train_valid && !train_matched && train_taken && train_holdable;

    any_invalid = valid != '1;
    victim = replace_pointer;
    for (int e = UBTB_ENTRIES - 1; e >= 0; e--) begin
      if (!valid[e]) victim = index_t'(e);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid           <= '0;
      counter         <= '0;
      replace_pointer <= '0;
    end else begin
      for (int e = 0; e < UBTB_ENTRIES; e++) begin
        if (allocate && (victim == index_t'(e))) begin
          valid[e]   <= 1'b1;
          counter[e] <= 2'd2;
        end else if (check_hits[e]) begin
          if (invalidate) valid[e] <= 1'b0;
          if (increment && (counter[e] != 2'd3)) counter[e] <= counter[e] + 1'b1;
          if (decrement && (counter[e] != 2'd0)) counter[e] <= counter[e] - 1'b1;
        end
      end
      if (allocate && !any_invalid) replace_pointer <= replace_pointer + 1'b1;
    end
  end

  // the tag, exit and target of an entry change only when it is allocated
  for (genvar e = 0; e < UBTB_ENTRIES; e++) begin : g_entry
    logic entry_clk;

    dgf_clock_gate u_gate (
        .clk        (clk),
        .enable     (allocate && (victim == index_t'(e))),
        .test_enable(1'b0),
        .gated_clk  (entry_clk)
    );

    ubtb_entry_t entry;

    always_ff @(posedge entry_clk) begin
      entry.tag    <= train_tag;
      entry.exit   <= check_exit;
      entry.target <= check_target;
    end

    assign entries[e] = entry;
  end

endmodule
