module dgf_fetch_train
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    // the history was folded into lookup, and the set fields address the writes outside
    /* verilator lint_off UNUSEDSIGNAL */
    input  train_t                         item,
    input  lookup_t                        lookup,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [         1:0] replace_way,
    input  btb_way_t        [BTB_WAYS-1:0] btb_ways,
    input  bimodal_row_t                   bimodal_row,
    input  tagged_row_t     [  TABLES-1:0] tagged_rows,
    input  indirect_entry_t                indirect_entry,
    output logic                           btb_write,
    output btb_way_t        [BTB_WAYS-1:0] btb_write_ways,
    output logic                           bimodal_write,
    output bimodal_row_t                   bimodal_write_row,
    output logic            [  TABLES-1:0] tagged_write,
    output tagged_row_t     [  TABLES-1:0] tagged_write_row,
    output logic                           indirect_write,
    output indirect_entry_t                indirect_write_entry
);

  localparam logic [2:0] WeakNotTaken = 3'd3;
  localparam logic [2:0] WeakTaken = 3'd4;

  // btb
  always_comb begin
    logic found;
    logic found_long;
    int found_way;
    int found_slot;
    logic fits;
    btb_branch_t long_branch;
    btb_short_t short_branch;
    btb_short_t wanted_short;
    btb_branch_t wanted_long;
    logic placed;
    int victim;
    logic [SHORT_W-1:0] delta;
    target_t stored_target;

    btb_write           = 1'b0;
    btb_write_ways      = btb_ways;
    long_branch         = '0;
    short_branch        = '0;
    found               = 1'b0;
    found_long          = 1'b0;
    found_way           = 0;
    found_slot          = 0;
    placed              = 1'b0;
    victim              = int'(replace_way);

    // a return keeps no target of its own
    stored_target       = (item.kind == KIND_RETURN) ? {item.block, item.offset} : item.target;
    fits                = short_reach(item.block, item.offset, stored_target);
    delta               = SHORT_W'(stored_target - {item.block, item.offset});

    wanted_short.valid  = 1'b1;
    wanted_short.offset = item.offset;
    wanted_short.kind   = item.kind;
    wanted_short.delta  = delta;
    wanted_long.valid   = 1'b1;
    wanted_long.offset  = item.offset;
    wanted_long.kind    = item.kind;
    wanted_long.target  = stored_target;

    for (int w = BTB_WAYS - 1; w >= 0; w--) begin
      if (btb_ways[w].tag == lookup.btb_tag) begin
        long_branch = long_entry(btb_ways[w]);
        if (long_branch.valid && long_branch.offset == item.offset) begin
          found      = 1'b1;
          found_long = 1'b1;
          found_way  = w;
        end
        for (int s = 1; s >= 0; s--) begin
          short_branch = short_entry(btb_ways[w], s);
          if (short_branch.valid && short_branch.offset == item.offset) begin
            found      = 1'b1;
            found_long = 1'b0;
            found_way  = w;
            found_slot = s;
          end
        end
      end
    end

    if (item.remove) begin
      if (found) begin
        btb_write = 1'b1;
        if (found_long) begin
          btb_write_ways[found_way].long_format = 1'b0;
          btb_write_ways[found_way].payload     = '0;
        end else begin
          btb_write_ways[found_way].payload[found_slot*20+19] = 1'b0;
        end
      end
    end else if (found && (item.taken || (item.kind != KIND_COND))) begin
      // a branch that fell through says nothing of its target
      if (found_long) begin
        long_branch = long_entry(btb_ways[found_way]);
        if (long_branch.kind != item.kind || long_branch.target != stored_target ||
            btb_ways[found_way].payload[STRADDLE_BIT] != item.straddle) begin
          btb_write = 1'b1;
          btb_write_ways[found_way].payload = 55'(wanted_long);
        end
      end else begin
        short_branch = short_entry(btb_ways[found_way], found_slot);
        if (short_branch.kind != item.kind || short_branch.delta != delta || !fits ||
            ((item.offset == '1) && (btb_ways[found_way].payload[STRADDLE_BIT] != item.straddle))) begin
          btb_write = 1'b1;
          if (fits) begin
            btb_write_ways[found_way].payload[found_slot*20+:20] = wanted_short;
          end else begin
            // a far target takes the whole way and drops the partner entry
            btb_write_ways[found_way].long_format = 1'b1;
            btb_write_ways[found_way].payload     = 55'(wanted_long);
          end
        end
      end
    end else if (item.taken) begin
      btb_write = 1'b1;
      if (fits) begin
        for (int w = BTB_WAYS - 1; w >= 0; w--) begin
          for (int s = 1; s >= 0; s--) begin
            if (!btb_ways[w].long_format && (btb_ways[w].tag == lookup.btb_tag) && !short_entry(
                    btb_ways[w], s
                ).valid && short_entry(
                    btb_ways[w], 1 - s
                ).valid) begin
              placed     = 1'b1;
              found_way  = w;
              found_slot = s;
            end
          end
        end
      end
      if (placed) begin
        btb_write_ways[found_way].payload[found_slot*20+:20] = wanted_short;
      end else begin
        for (int w = BTB_WAYS - 1; w >= 0; w--) begin
          if (!long_entry(
                  btb_ways[w]
              ).valid && !short_entry(
                  btb_ways[w], 0
              ).valid && !short_entry(
                  btb_ways[w], 1
              ).valid) begin
            victim = w;
          end
        end
        btb_write_ways[victim].tag = lookup.btb_tag;
        if (fits) begin
          btb_write_ways[victim].long_format = 1'b0;
          btb_write_ways[victim].payload     = {15'b0, 20'b0, wanted_short};
        end else begin
          btb_write_ways[victim].long_format = 1'b1;
          btb_write_ways[victim].payload     = 55'(wanted_long);
        end
        found_way = victim;
      end
    end

    // the flag of the written way follows the entry at offset 15, and a long entry alone
    if (btb_write && !item.remove &&
        (btb_write_ways[found_way].long_format || (item.offset == '1))) begin
      btb_write_ways[found_way].payload[STRADDLE_BIT] = item.straddle;
    end
  end

  // direction tables, trained by conditional branches only
  always_comb begin
    logic [TABLES-1:0] hit;
    int provider;
    int alternate;
    logic provider_prediction;
    logic alternate_prediction;
    logic prediction;
    logic [2:0] counter;
    logic [1:0] base;
    logic allocated;

    bimodal_write     = 1'b0;
    bimodal_write_row = bimodal_row;
    counter           = '0;
    tagged_write      = '0;
    tagged_write_row  = tagged_rows;
    provider          = -1;
    alternate         = -1;
    allocated         = 1'b0;

    for (int t = 0; t < TABLES; t++) begin
      hit[t] = (tagged_rows[t].tag == lookup.tagged_tag[t]);
      if (hit[t]) begin
        alternate = provider;
        provider  = t;
      end
    end

    base = bimodal_row[item.offset];
    provider_prediction = (provider >= 0) ? tagged_rows[provider[1:0]].counter[item.offset][2] : base[1];
    alternate_prediction = (alternate >= 0) ? tagged_rows[alternate[1:0]].counter[item.offset][2] :
        base[1];
    prediction = provider_prediction;

    if (!item.from_decode && (item.kind == KIND_COND)) begin
      if (provider >= 0) begin
        counter = tagged_rows[provider[1:0]].counter[item.offset];
        if (item.taken && counter != 3'd7) counter = counter + 1'b1;
        if (!item.taken && counter != 3'd0) counter = counter - 1'b1;
        tagged_write[provider[1:0]] = 1'b1;
        tagged_write_row[provider[1:0]].counter[item.offset] = counter;
        if (provider_prediction != alternate_prediction) begin
          tagged_write_row[provider[1:0]].useful = (provider_prediction == item.taken);
        end
      end else begin
        if (item.taken && base != 2'd3) base = base + 1'b1;
        if (!item.taken && base != 2'd0) base = base - 1'b1;
        bimodal_write = (base != bimodal_row[item.offset]);
        bimodal_write_row[item.offset] = base;
      end

      // a misprediction allocates in a longer table
      if (prediction != item.taken) begin
        for (int t = 0; t < TABLES; t++) begin
          if (t > provider && !allocated && !tagged_rows[t].useful) begin
            allocated = 1'b1;
            tagged_write[t] = 1'b1;
            tagged_write_row[t].tag = lookup.tagged_tag[t];
            tagged_write_row[t].useful = 1'b0;
            for (int s = 0; s < SLOTS; s++) begin
              tagged_write_row[t].counter[s] = WeakNotTaken;
            end
            tagged_write_row[t].counter[item.offset] = item.taken ? WeakTaken : WeakNotTaken;
          end
        end
        if (!allocated) begin
          for (int t = 0; t < TABLES; t++) begin
            if (t > provider) begin
              tagged_write[t] = 1'b1;
              tagged_write_row[t].useful = 1'b0;
            end
          end
        end
      end
    end
  end

  // indirect targets
  always_comb begin
    indirect_write = !item.from_decode &&
        ((item.kind == KIND_INDIRECT) || (item.kind == KIND_INDIRECT_CALL)) &&
        ((indirect_entry.tag != lookup.indirect_tag) || (indirect_entry.target != item.target));
    indirect_write_entry.tag = lookup.indirect_tag;
    indirect_write_entry.target = item.target;
  end

endmodule
