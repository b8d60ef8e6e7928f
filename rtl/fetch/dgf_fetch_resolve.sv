module dgf_fetch_resolve
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    input  target_t                        block_start,
    input  logic                           gated,
    // p1 compares tags; the set fields were the array addresses
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_t                        lookup,
    input  indirect_entry_t                indirect_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input  btb_way_t        [BTB_WAYS-1:0] btb_ways,
    input  bimodal_row_t                   bimodal_row,
    input  tagged_row_t     [  TABLES-1:0] tagged_rows,
    output logic                           hit,
    output offset_t                        exit_offset,
    output kind_e                          kind,
    output target_t                        target,
    output logic                           straddle,
    output logic                           indirect_hit,
    output logic            [   SLOTS-1:0] settled
);

  candidate_t [BTB_SLOTS-1:0] candidates;
  logic [SLOTS-1:0] direction;

  // upper bits of short targets, ready before the btb is read
  short_high_t high_up;
  short_high_t high_down;

  assign high_up   = block_start[TARGET_W-1:SHORT_W] + 1'b1;
  assign high_down = block_start[TARGET_W-1:SHORT_W] - 1'b1;

  always_comb begin
    btb_branch_t long_branch;
    btb_short_t short_branch;
    block_t block;
    logic [TABLES-1:0] table_hit;
    int provider;
    int alternate;
    logic alternate_taken;
    block = block_start[TARGET_W-1:OFFSET_W];

    // btb hits
    for (int w = 0; w < BTB_WAYS; w++) begin
      long_branch = long_entry(btb_ways[w]);
      candidates[2*w] = '{
          valid: long_branch.valid,
          offset: long_branch.offset,
          kind: long_branch.kind,
          target: long_branch.target
      };
      short_branch = short_entry(btb_ways[w], 1);
      candidates[2*w+1] = '{
          valid: short_branch.valid,
          offset: short_branch.offset,
          kind: short_branch.kind,
          target:
          short_target_split
          (
            block, high_up, high_down, short_branch.offset, short_branch.delta
          )
      };
      if (!btb_ways[w].long_format) begin
        short_branch = short_entry(btb_ways[w], 0);
        candidates[2*w] = '{
            valid: short_branch.valid,
            offset: short_branch.offset,
            kind: short_branch.kind,
            target:
            short_target_split
            (
              block, high_up, high_down, short_branch.offset, short_branch.delta
            )
        };
      end
      if (gated || (btb_ways[w].tag != lookup.btb_tag)) begin
        candidates[2*w].valid   = 1'b0;
        candidates[2*w+1].valid = 1'b0;
      end
    end

    // longest matching table provides the direction
    provider  = -1;
    alternate = -1;
    for (int t = 0; t < TABLES; t++) begin
      table_hit[t] = tagged_rows[t].tag == lookup.tagged_tag[t];
      if (table_hit[t]) begin
        alternate = provider;
        provider  = t;
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      direction[s] = (provider >= 0) ? tagged_rows[provider[1:0]].counter[s][2] : bimodal_row[s][1];
    end

    // slots whose taken training would write back what was read: the counter saturated, and the
    // useful bit set or left alone because the alternate agrees
    for (int s = 0; s < SLOTS; s++) begin
      alternate_taken = (alternate >= 0) ? tagged_rows[alternate[1:0]].counter[s][2] :
          bimodal_row[s][1];
      if (provider >= 0) begin
        settled[s] = (tagged_rows[provider[1:0]].counter[s] == 3'd7) &&
            (tagged_rows[provider[1:0]].useful || alternate_taken);
      end else begin
        settled[s] = bimodal_row[s] == 2'd3;
      end
    end

    indirect_hit = !gated && (indirect_entry.tag == lookup.indirect_tag);
  end

  // first taken branch at or after the block start. Each candidate is weighed against the others
  // in parallel, and the winner drives an and-or select, so the late direction bits pass through
  // two gates rather than an exit encoder and an index mux.
  always_comb begin
    logic [BTB_SLOTS-1:0] taken;
    logic [BTB_SLOTS-1:0] first;
    logic [BTB_SLOTS-1:0][BTB_SLOTS-1:0] ahead;
    for (int c = 0; c < BTB_SLOTS; c++) begin
      taken[c] = candidates[c].valid &&
          (candidates[c].offset >= block_start[OFFSET_W-1:0]) &&
          ((candidates[c].kind != KIND_COND) || direction[candidates[c].offset]);
      for (int d = 0; d < BTB_SLOTS; d++) begin
        ahead[c][d] = (d != c) && ((candidates[d].offset < candidates[c].offset) ||
                                   ((candidates[d].offset == candidates[c].offset) && (d < c)));
      end
    end
    for (int c = 0; c < BTB_SLOTS; c++) begin
      first[c] = taken[c] && ((taken & ahead[c]) == '0);
    end
    hit         = (taken != '0);
    exit_offset = '0;
    kind        = kind_e'('0);
    target      = '0;
    straddle    = 1'b0;
    for (int c = 0; c < BTB_SLOTS; c++) begin
      exit_offset = exit_offset | (first[c] ? candidates[c].offset : '0);
      kind = kind_e'(kind | (first[c] ? candidates[c].kind : kind_e'('0)));
      target = target | (first[c] ? candidates[c].target : '0);
      straddle = straddle || (first[c] && (candidates[c].offset == '1) &&
                                    btb_ways[c>>1].payload[STRADDLE_BIT]);
    end
  end

endmodule
