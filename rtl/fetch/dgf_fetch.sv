module dgf_fetch
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                [PADDR_W-1:0] reset_vector,
          dgf_ftq_if.fetch                   ftq,
          dgf_predict_if.fetch               predict,
          dgf_branch_if.sink                 branch,
          dgf_commit_if.sink                 commit,
          dgf_flush_if.sink                  flush,
          dgf_fence_if.fetch                 fence,
          dgf_event_if.fetch                 events
);

  localparam int WaitLimit = 3;

  // a branch candidate of the block in p1 and p2
  typedef struct packed {
    logic    valid;
    offset_t offset;
    kind_e   kind;
    target_t target;
  } candidate_t;

  // restart
  logic started;
  logic out_of_reset;
  logic walking;
  logic [BIMODAL_SET_W-1:0] walk_index;
  logic backend_redirect;
  logic decode_redirect;
  logic any_redirect;
  vaddr_t redirect_pc;

  // repair, partial reads of records and entries
  /* verilator lint_off UNUSEDSIGNAL */

  // return-stack repair, one cycle after the redirect
  logic repair_valid;
  record_t repair_record;

  // decode repair
  ftq_entry_t decode_entry;
  ftq_entry_t record_entry;
  target_t decode_end;
  hist_t decode_hist;

  /* verilator lint_on UNUSEDSIGNAL */

  // history
  hist_t hist_q;
  hist_t hist_base;
  hist_t p0_hist;
  hist_t mispredict_hist;
  hist_t committed_hist;

  // history of each branch record, kept in flops so a mispredict repairs it in its own cycle
  hist_t record_hist[BRQ_DEPTH];
  logic [1:0] record_end[BRQ_DEPTH];

  // p0
  vaddr_t next_pc_q;
  vaddr_t p0_pc;
  logic p0_launch;
  logic p0_wants;
  logic p0_gated;
  logic p0_prealloc;
  lookup_t p0_lookup;
  logic space_ok;

  // p1
  logic p1_valid;
  vaddr_t p1_pc;
  logic p1_gated;
  logic p1_prealloc;
  ftq_idx_t p1_slot;
  logic p1_live;
  logic p1_allocate;
  // p1 compares tags; the set fields were the array addresses
  /* verilator lint_off UNUSEDSIGNAL */
  lookup_t p1_lookup;
  /* verilator lint_on UNUSEDSIGNAL */
  candidate_t [BTB_SLOTS-1:0] p1_candidates;
  logic [SLOTS-1:0] p1_direction;
  logic p1_indirect_hit;
  logic p1_hit;
  offset_t p1_exit;
  kind_e p1_kind;
  target_t p1_target;
  logic p1_straddle;

  // branch-free filter
  logic filter_hit;

  logic redirect_waiting;

  // micro-btb
  logic ubtb_hit;
  offset_t ubtb_exit;
  target_t ubtb_target;
  logic p1_ubtb_redirect;
  vaddr_t early_pc;
  hist_t early_hist;
  logic p2_ubtb_redirected;
  logic p2_ubtb_same;
  logic p2_holdable;
  logic p2_agree;
  logic p2_override;
  logic p2_keep_p1;
  vaddr_t p2_next_pc;
  vaddr_t p2_sequential_pc;
  logic p2_invalid;
  hist_t p2_hist;

  // p2
  logic p2_valid;
  block_t p2_block;
  block_t p2_next_block;
  ftq_idx_t p2_slot;
  logic p2_stub;
  logic p2_straddle;
  logic p2_exit_taken;
  logic p2_hit;
  target_t p2_btb_target;
  logic p2_indirect_hit;
  target_t p2_indirect_target;
  logic p2_live;
  logic p2_taken;
  offset_t p2_exit;
  kind_e p2_kind;
  target_t p2_target;
  vaddr_t p2_target_pc;

  // a taken branch that straddles into the next block: that block follows as a stub whose exit is
  // at its first halfword, and takes the queue state of the block before it
  logic stub_next;
  logic stub_allocate;
  logic stub_pending;
  target_t stub_target;
  hist_t stub_hist;
  logic [RAS_IDX_W-1:0] stub_ras_pointer;
  target_t stub_ras_top;

  // arrays
  logic btb_read;
  logic tage_read;
  logic indirect_read;
  lookup_t read_lookup;
  btb_way_t [BTB_WAYS-1:0] btb_ways;
  bimodal_row_t bimodal_row;
  tagged_row_t [TABLES-1:0] tagged_rows;
  indirect_entry_t indirect_entry;
  logic btb_write;
  btb_way_t [BTB_WAYS-1:0] btb_write_ways;
  logic bimodal_write;
  bimodal_row_t bimodal_write_row;
  logic [TABLES-1:0] tagged_write;
  tagged_row_t [TABLES-1:0] tagged_write_row;
  logic indirect_write;
  indirect_entry_t indirect_write_entry;

  // return stack
  logic [RAS_IDX_W-1:0] ras_pointer;
  target_t ras_top;
  logic ras_push;
  logic ras_pop;
  logic ras_repair;
  logic [RAS_IDX_W-1:0] ras_repair_pointer;
  target_t ras_repair_top;
  logic ras_repair_push;
  logic ras_repair_pop;
  target_t ras_repair_link;

  // fetch-target queue
  ftq_idx_t tail_index;
  ftq_pointer_t used;
  ftq_idx_t redirect_index;
  target_t prediction_read_target;
  // released blocks, taken from decode into registers
  logic release_valid_q;
  ftq_idx_t release_ftq_q;
  logic release_has_branch_q;

  // a released block trains the filter from its address and prediction alone
  /* verilator lint_off UNUSEDSIGNAL */
  ftq_entry_t release_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  // branch records
  logic record_allocate;
  record_t allocate_record;
  brq_idx_t record_write_index;
  logic [DECODE_WIDTH-1:0] taken_lanes;
  logic [DECODE_WIDTH-1:0] pending_lanes;
  logic pending_record;
  ftq_idx_t pending_ftq;
  logic [DECODE_WIDTH-1:0][OFFSET_W-1:0] lane_offset;
  logic [DECODE_WIDTH-1:0] lane_straddle;
  logic [DECODE_WIDTH-1:0] lane_jalr;
  logic [DECODE_WIDTH-1:0] lane_call;
  logic [DECODE_WIDTH-1:0] lane_return;
  logic [DECODE_WIDTH-1:0][FTQ_IDX_W-1:0] lane_ftq;
  logic records_full;
  brq_idx_t allocate_index;
  logic train_available;
  logic train_read;
  logic train_data_valid;
  logic train_taken;
  logic train_mispredicted;
  target_t train_target;
  record_t read_record;

  // training stage
  logic fix_valid;
  logic fix_take;
  logic fix_load;
  logic fix_remove;
  logic fix_call;
  logic fix_straddle;
  target_t fix_link;
  target_t fix_end;
  target_t fix_target;
  logic a_issued;
  logic t_valid;
  logic t_writing;
  logic t_free_next;
  train_t t_item;
  lookup_t t_lookup;
  train_t w_item;
  lookup_t w_lookup;
  logic [1:0] t_wait;
  logic train_grant;
  logic [1:0] replace_way;
  logic btb_write_raw;
  logic bimodal_write_raw;
  logic [TABLES-1:0] tagged_write_raw;
  logic indirect_write_raw;

  function automatic vaddr_t pc_of(target_t target);
    vaddr_t pc;
    pc.invalid = 1'b0;
    pc.addr    = {target, 1'b0};
    return pc;
  endfunction

  // redirect sources, oldest first
  assign backend_redirect = flush.valid || (branch.valid && branch.mispredict) || !started;

  assign decode_redirect  = predict.redirect_valid && !backend_redirect;
  assign any_redirect     = backend_redirect || decode_redirect;

  always_comb begin
    if (!started) begin
      redirect_pc.invalid = 1'b0;
      redirect_pc.addr    = VADDR_W'(reset_vector);
    end else if (flush.valid) begin
      redirect_pc = flush.pc;
    end else if (branch.valid && branch.mispredict) begin
      redirect_pc = branch.redirect_pc;
    end else begin
      redirect_pc = predict.redirect_pc;
    end
  end

  // predictor arrays are cleared by a walk after reset, then the reset vector is fetched
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking      <= 1'b1;
      walk_index   <= '0;
      out_of_reset <= 1'b0;
      started      <= 1'b0;
    end else begin
      if (walking) begin
        walk_index <= walk_index + 1'b1;
        if (walk_index == '1) walking <= 1'b0;
      end
      out_of_reset <= !walking;
      started      <= out_of_reset;
    end
  end

  // repair state from the mispredicted branch's record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_valid <= 1'b0;
    end else begin
      repair_valid <= started && !flush.valid && branch.valid && branch.mispredict &&
          branch.record_valid;
    end
  end

  assign repair_record = read_record;

  for (genvar r = 0; r < BRQ_DEPTH; r++) begin : g_record
    logic record_clk;
    hist_t hist;
    logic [1:0] end_bits;

    dgf_clock_gate u_gate (
        .clk        (clk),
        .enable     (record_allocate && (record_write_index == brq_idx_t'(r))),
        .test_enable(1'b0),
        .gated_clk  (record_clk)
    );

    always_ff @(posedge record_clk) begin
      hist     <= allocate_record.hist;
      end_bits <= allocate_record.offset[1:0];
    end

    assign record_hist[r] = hist;
    assign record_end[r]  = end_bits;
  end

  assign mispredict_hist = branch.taken ? push_history(
      record_hist[branch.record],
      TARGET_W'(record_end[branch.record]),
      branch.target.addr[VADDR_W-1:1]
  ) : record_hist[branch.record];

  // history after the youngest record that has trained, for a flush from commit; records train
  // in order a few cycles after they commit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed_hist <= '0;
    end else if (train_data_valid) begin
      committed_hist <= train_taken ?
          push_history(read_record.hist, {read_record.block, read_record.offset}, train_target) :
          read_record.hist;
    end
  end

  // decode repair from the redirecting block's entry

  assign decode_end = predict.redirect_link.addr[VADDR_W-1:1] -
      target_t'({predict.redirect_straddle, !predict.redirect_straddle});
  assign decode_hist = predict.redirect_taken ? push_history(
      decode_entry.hist, decode_end, predict.redirect_pc.addr[VADDR_W-1:1]
  ) : decode_entry.hist;

  // history seen by p0
  always_comb begin
    if (!started) hist_base = '0;
    else if (flush.valid) hist_base = committed_hist;
    else if (branch.valid && branch.mispredict && branch.record_valid) hist_base = mispredict_hist;
    else if (decode_redirect) hist_base = decode_hist;
    else hist_base = hist_q;

    // a hit in p1 shifts in the same bits as p2 would for its exit and target
    if (p1_ubtb_redirect) begin
      early_hist =
          push_history(hist_q, {p1_pc.addr[VADDR_W-1:FETCH_OFFSET_W], ubtb_exit}, ubtb_target);
    end else begin
      early_hist = hist_q;
    end

    if (any_redirect) p0_hist = hist_base;
    else if (p2_override && p2_hit) p0_hist = push_history(p2_hist, {p2_block, p2_exit}, p2_target);
    else if (p2_override) p0_hist = p2_hist;
    else p0_hist = early_hist;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hist_q <= '0;
    end else begin
      hist_q <= p0_hist;
    end
  end

  // p0: pick the next block
  // one entry is kept back for a stub that follows a block whose p1 successor was not launched.
  // a stub taking its entry in this cycle counts like a block in p1, because the block launched
  // beside it can straddle in turn and then needs the entry kept back.
  assign stub_pending = p2_valid && p2_hit && p2_straddle && !p1_valid;
  assign space_ok = (used + ftq_pointer_t'(p1_valid || stub_pending)) <
      ftq_pointer_t'(FTQ_DEPTH - 1);
  assign p0_wants = any_redirect || space_ok;

  // the micro-btb hit selects first, so redirects and p2's override pass one level only
  assign p1_ubtb_redirect = p1_valid && ubtb_hit;
  assign early_pc = p1_ubtb_redirect ? pc_of(ubtb_target) : next_pc_q;

  always_comb begin
    if (any_redirect) p0_pc = redirect_pc;
    else if (p2_override) p0_pc = p2_next_pc;
    else p0_pc = early_pc;
  end

  assign p0_launch = p0_wants && !train_grant;
  assign p0_prealloc = any_redirect;
  // the filter is looked up with the next block in order, which sits in a register from the
  // cycle before, so only the taken and redirect checks come late
  assign p0_gated = filter_hit && !any_redirect && !p2_override && !p1_ubtb_redirect &&
      (next_pc_q.addr[FETCH_OFFSET_W-1:0] == '0);
  assign p0_lookup = lookup_of(p0_pc.addr[VADDR_W-1:FETCH_OFFSET_W], p0_hist, 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_pc_q <= '0;
    end else if (p0_launch) begin
      next_pc_q.invalid <= p0_pc.invalid;
      next_pc_q.addr    <= {p0_pc.addr[VADDR_W-1:FETCH_OFFSET_W] + 1'b1, {FETCH_OFFSET_W{1'b0}}};
    end else if (any_redirect || p2_override || p1_ubtb_redirect) begin
      next_pc_q <= p0_pc;
    end
  end

  // array reads: a launched block that the filter does not gate, or a training read
  assign read_lookup   = train_grant ? t_lookup : p0_lookup;
  assign btb_read      = train_grant || (p0_launch && !p0_gated);
  assign tage_read     = train_grant || (p0_launch && !p0_gated);
  assign indirect_read = train_grant || (p0_launch && !p0_gated);

  dgf_fetch_arrays u_arrays (
      .clk                 (clk),
      .clear               (walking),
      .clear_index         (walk_index),
      .btb_read            (btb_read),
      .tage_read           (tage_read),
      .indirect_read       (indirect_read),
      .read_lookup         (read_lookup),
      .btb_ways            (btb_ways),
      .bimodal_row         (bimodal_row),
      .tagged_rows         (tagged_rows),
      .indirect_entry      (indirect_entry),
      .btb_write           (btb_write),
      .btb_write_set       (w_lookup.btb_set),
      .btb_write_ways      (btb_write_ways),
      .bimodal_write       (bimodal_write),
      .bimodal_write_set   (w_lookup.bimodal_set),
      .bimodal_write_row   (bimodal_write_row),
      .tagged_write        (tagged_write),
      .tagged_write_set    (w_lookup.tagged_set),
      .tagged_write_row    (tagged_write_row),
      .indirect_write      (indirect_write),
      .indirect_write_set  (w_lookup.indirect_set),
      .indirect_write_entry(indirect_write_entry)
  );

  // p1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
    end else begin
      p1_valid <= p0_launch;
    end
  end

  logic p1_clk;

  dgf_clock_gate u_p1_gate (
      .clk        (clk),
      .enable     (p0_launch),
      .test_enable(1'b0),
      .gated_clk  (p1_clk)
  );

  always_ff @(posedge p1_clk) begin
    p1_pc       <= p0_pc;
    p1_gated    <= p0_gated;
    p1_prealloc <= p0_prealloc;
    p1_slot     <= redirect_index;
    p1_lookup   <= p0_lookup;
  end

  // upper bits of short targets, ready before the btb is read
  short_high_t high_up;
  short_high_t high_down;

  assign high_up   = p1_pc.addr[VADDR_W-1:SHORT_W+1] + 1'b1;
  assign high_down = p1_pc.addr[VADDR_W-1:SHORT_W+1] - 1'b1;

  always_comb begin
    btb_branch_t long_branch;
    btb_short_t short_branch;
    block_t block;
    logic [TABLES-1:0] hit;
    int provider;
    block = p1_pc.addr[VADDR_W-1:FETCH_OFFSET_W];

    // btb hits
    for (int w = 0; w < BTB_WAYS; w++) begin
      long_branch = long_entry(btb_ways[w]);
      p1_candidates[2*w] = '{
          valid: long_branch.valid,
          offset: long_branch.offset,
          kind: long_branch.kind,
          target: long_branch.target
      };
      short_branch = short_entry(btb_ways[w], 1);
      p1_candidates[2*w+1] = '{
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
        p1_candidates[2*w] = '{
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
      if (p1_gated || (btb_ways[w].tag != p1_lookup.btb_tag)) begin
        p1_candidates[2*w].valid   = 1'b0;
        p1_candidates[2*w+1].valid = 1'b0;
      end
    end

    // longest matching table provides the direction
    provider = -1;
    for (int t = 0; t < TABLES; t++) begin
      hit[t] = tagged_rows[t].tag == p1_lookup.tagged_tag[t];
      if (hit[t]) provider = t;
    end
    for (int s = 0; s < SLOTS; s++) begin
      p1_direction[s] = (provider >= 0) ? tagged_rows[provider[1:0]].counter[s][2] : bimodal_row[s][1];
    end

    p1_indirect_hit = !p1_gated && (indirect_entry.tag == p1_lookup.indirect_tag);
  end

  // first taken branch at or after the block start. Each candidate is weighed against the others
  // in parallel, and the winner drives an and-or select, so the late direction bits pass through
  // two gates rather than an exit encoder and an index mux.
  always_comb begin
    logic [BTB_SLOTS-1:0] taken;
    logic [BTB_SLOTS-1:0] first;
    logic [BTB_SLOTS-1:0][BTB_SLOTS-1:0] ahead;
    for (int c = 0; c < BTB_SLOTS; c++) begin
      taken[c] = p1_candidates[c].valid &&
          (p1_candidates[c].offset >= p1_pc.addr[FETCH_OFFSET_W-1:1]) &&
          ((p1_candidates[c].kind != KIND_COND) || p1_direction[p1_candidates[c].offset]);
      for (int d = 0; d < BTB_SLOTS; d++) begin
        ahead[c][d] = (d != c) && ((p1_candidates[d].offset < p1_candidates[c].offset) ||
                                   ((p1_candidates[d].offset == p1_candidates[c].offset) && (d < c)));
      end
    end
    for (int c = 0; c < BTB_SLOTS; c++) begin
      first[c] = taken[c] && ((taken & ahead[c]) == '0);
    end
    p1_hit      = (taken != '0);
    p1_exit     = '0;
    p1_kind     = kind_e'('0);
    p1_target   = '0;
    p1_straddle = 1'b0;
    for (int c = 0; c < BTB_SLOTS; c++) begin
      p1_exit = p1_exit | (first[c] ? p1_candidates[c].offset : '0);
      p1_kind = kind_e'(p1_kind | (first[c] ? p1_candidates[c].kind : kind_e'('0)));
      p1_target = p1_target | (first[c] ? p1_candidates[c].target : '0);
      p1_straddle = p1_straddle || (first[c] && (p1_candidates[c].offset == '1) &&
                                    btb_ways[c>>1].payload[STRADDLE_BIT]);
    end
  end

  // branch-free filter
  dgf_fetch_filter u_filter (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_block(next_pc_q.addr[VADDR_W-1:FETCH_OFFSET_W]),
      .hit(filter_hit),
      .insert      (release_valid_q && !release_has_branch_q &&
                    (release_entry.pc[OFFSET_W-1:0] == '0) &&
                    release_entry.pred_valid && !release_entry.pred_taken),
      .remove(release_valid_q && release_has_branch_q),
      .update_block(release_entry.pc[TARGET_W-1:OFFSET_W]),
      .clear(fence.icache_invalidate_request)
  );


  // decode's release includes rename's ready, so it is acted on a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_valid_q <= 1'b0;
    end else begin
      release_valid_q <= predict.release_valid;
    end
  end

  always_ff @(posedge clk) begin
    release_ftq_q        <= predict.release_ftq;
    release_has_branch_q <= predict.release_has_branch;
  end

  // p2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p2_valid <= 1'b0;
      p2_stub  <= 1'b0;
    end else begin
      p2_valid <= p1_live || stub_next;
      p2_stub  <= stub_next;
    end
  end

  // a block that survives p1 takes its queue entry and can go to the icache at once
  // the block in p1 survives p2's override only when it is the next block in order and becomes
  // the stub of a straddling exit
  assign p1_live = p1_valid && !any_redirect && (!p2_override || p2_keep_p1);
  assign p1_allocate = p1_live && !p1_prealloc;
  assign stub_next = p2_taken && p2_straddle;
  assign stub_allocate = stub_next && (!p1_valid || p2_ubtb_redirected);

  always_ff @(posedge clk) begin
    if (p1_valid || stub_next) begin
      p2_slot     <= (p1_prealloc && !stub_next) ? p1_slot : tail_index;
      p2_hit      <= p1_hit && !stub_next;
      p2_straddle <= p1_straddle && !stub_next;
    end
  end

  // the stub registers load in few cycles and are clocked only then
  logic stub_clk;

  dgf_clock_gate u_stub_gate (
      .clk        (clk),
      .enable     (stub_next),
      .test_enable(1'b0),
      .gated_clk  (stub_clk)
  );

  always_ff @(posedge clk) begin
    if (p1_valid) begin
      p2_block           <= p1_pc.addr[VADDR_W-1:FETCH_OFFSET_W];
      p2_next_block      <= p1_pc.addr[VADDR_W-1:FETCH_OFFSET_W] + 1'b1;
      p2_invalid         <= p1_pc.invalid;
      p2_hist            <= hist_q;
      p2_exit            <= p1_exit;
      p2_kind            <= p1_kind;
      p2_btb_target      <= p1_target;
      p2_indirect_hit    <= p1_indirect_hit;
      p2_indirect_target <= indirect_entry.target;
    end
  end

  // the stub keeps its own target and queue state off the p1 to p2 path
  always_ff @(posedge stub_clk) begin
    stub_target      <= p2_target;
    stub_hist        <= p2_hist;
    stub_ras_pointer <= ras_pointer;
    stub_ras_top     <= ras_top;
  end

  // target of the exit
  always_comb begin
    p2_live = p2_valid && !any_redirect;
    p2_taken = p2_live && p2_hit;
    p2_exit_taken = p2_stub || (p2_hit && !p2_straddle);
    // the indirect target is chosen here, off the btb's compare and select in p1
    if (p2_kind == KIND_RETURN) p2_target = ras_top;
    else if (((p2_kind == KIND_INDIRECT) || (p2_kind == KIND_INDIRECT_CALL)) && p2_indirect_hit)
      p2_target = p2_indirect_target;
    else p2_target = p2_btb_target;
    p2_target_pc = pc_of(p2_target);
    p2_sequential_pc.invalid = p2_invalid;
    p2_sequential_pc.addr = {p2_next_block, {FETCH_OFFSET_W{1'b0}}};
    p2_next_pc = p2_hit ? p2_target_pc : p2_sequential_pc;
  end

  // micro-btb check: p2 agrees only with a taken direct exit inside the block at the same exit and
  // target. Every other taken exit, and a micro-btb redirect that p2 does not take, overrides.
  assign p2_holdable = !p2_straddle &&
      ((p2_kind == KIND_COND) || (p2_kind == KIND_JUMP) || (p2_kind == KIND_CALL));
  assign p2_agree = p2_ubtb_redirected && p2_hit && p2_holdable && p2_ubtb_same;
  assign p2_override = p2_live && (p2_hit ? !p2_agree : p2_ubtb_redirected);
  assign p2_keep_p1 = p2_hit && p2_straddle && !p2_ubtb_redirected;

  dgf_fetch_ubtb u_ubtb (
      .clk             (clk),
      .rst_n           (rst_n),
      .lookup_tag      (p1_pc.addr[FETCH_OFFSET_W+:UBTB_TAG_W]),
      .lookup_offset   (p1_pc.addr[FETCH_OFFSET_W-1:1]),
      .hit_redirect    (ubtb_hit),
      .hit_exit        (ubtb_exit),
      .hit_target      (ubtb_target),
      .check_load      (p1_valid || stub_next),
      .check_clear     (stub_next || !p1_valid),
      .check_exit      (p2_exit),
      .check_target    (p2_btb_target),
      .check_redirected(p2_ubtb_redirected),
      .check_same      (p2_ubtb_same),
      .train_valid     (p2_live && !p2_stub),
      .train_tag       (p2_block[UBTB_TAG_W-1:0]),
      .train_taken     (p2_hit),
      .train_holdable  (p2_holdable)
  );

  // return stack. The link adds to the exit offset alone and takes the next block from its register
  // on a carry, so no block-wide add lies before the stack's entries.
  logic [OFFSET_W:0] link_offset;
  target_t push_link;

  assign link_offset = {1'b0, p2_exit} + (OFFSET_W + 1)'({p2_straddle, !p2_straddle});
  assign push_link = {link_offset[OFFSET_W] ? p2_next_block : p2_block, link_offset[OFFSET_W-1:0]};

  assign ras_push = p2_taken && ((p2_kind == KIND_CALL) || (p2_kind == KIND_INDIRECT_CALL));
  assign ras_pop = p2_taken && (p2_kind == KIND_RETURN);

  always_comb begin
    ras_repair = 1'b0;
    ras_repair_pointer = repair_record.ras_pointer;
    ras_repair_top = repair_record.ras_top;
    ras_repair_push = 1'b0;
    ras_repair_pop = 1'b0;
    ras_repair_link    = {repair_record.block, repair_record.offset} +
        target_t'({repair_record.straddle, !repair_record.straddle});
    if (decode_redirect) begin
      ras_repair         = 1'b1;
      ras_repair_pointer = decode_entry.ras_pointer;
      ras_repair_top     = decode_entry.ras_top;
      ras_repair_push    = predict.redirect_taken && predict.redirect_call;
      ras_repair_link    = predict.redirect_link.addr[VADDR_W-1:1];
    end else if (repair_valid && !backend_redirect) begin
      ras_repair      = 1'b1;
      ras_repair_push = repair_record.call;
      ras_repair_pop  = repair_record.ret;
    end
  end

  dgf_fetch_ras u_ras (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (walking),
      .clear_index   (walk_index[RAS_IDX_W-1:0]),
      .push          (ras_push),
      .pop           (ras_pop),
      .push_target   (push_link),
      .repair        (ras_repair),
      .repair_pointer(ras_repair_pointer),
      .repair_top    (ras_repair_top),
      .repair_push   (ras_repair_push),
      .repair_pop    (ras_repair_pop),
      .repair_link   (ras_repair_link),
      .pointer       (ras_pointer),
      .top           (ras_top)
  );

  // fetch-target queue
  ftq_prediction_t prediction;

  always_comb begin
    prediction.taken       = p2_exit_taken;
    prediction.offset      = p2_stub ? '0 : p2_exit;
    prediction.target      = p2_stub ? stub_target : p2_target;
    prediction.hist        = p2_stub ? stub_hist : p2_hist;
    prediction.ras_pointer = p2_stub ? stub_ras_pointer : ras_pointer;
    prediction.ras_top     = p2_stub ? stub_ras_top : ras_top;
  end

  dgf_fetch_ftq u_ftq (
      .clk             (clk),
      .rst_n           (rst_n),
      .out_of_reset    (out_of_reset),
      .backend_redirect(backend_redirect),
      .any_redirect    (any_redirect),
      .redirect_pc     (redirect_pc),
      .redirect_ftq    (predict.redirect_ftq),
      .redirect_index  (redirect_index),
      .p1_allocate     (p1_allocate),
      .p1_pc           (p1_pc),
      .stub_allocate   (stub_allocate),
      .stub_pc         (p2_sequential_pc),
      .tail_index      (tail_index),
      .used            (used),
      .prediction_write(p2_live),
      .prediction_slot (p2_slot),
      .prediction      (prediction),
      .release_valid   (release_valid_q),
      .release_ftq     (release_ftq_q),
      .release_entry   (release_entry),
      .read_ftq        (predict.read_ftq),
      .pred_taken      (predict.pred_taken),
      .pred_offset     (predict.pred_offset),
      .pred_target     (prediction_read_target),
      .redirect_entry  (decode_entry),
      .record_ftq      (pending_ftq),
      .record_entry    (record_entry),
      .ftq             (ftq)
  );

  assign predict.pred_target = pc_of(prediction_read_target);

  // Branch records are taken from decode into registers and written a cycle later, so rename's
  // ready, which is part of record_valid, ends at these registers. The lanes' fields load every
  // cycle and the registered valid bits pick the lane.
  always_comb begin
    for (int i = 0; i < DECODE_WIDTH; i++) begin
      predict.record_ready[i] = !records_full && rst_n;
      predict.record_idx[i]   = allocate_index;
      taken_lanes[i]          = predict.record_valid[i] && !records_full && !backend_redirect;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_lanes <= '0;
    end else begin
      pending_lanes <= taken_lanes;
    end
  end

  always_ff @(posedge clk) begin
    lane_offset   <= predict.record_offset;
    lane_straddle <= predict.record_straddle;
    lane_jalr     <= predict.record_jalr;
    lane_call     <= predict.record_call;
    lane_return   <= predict.record_return;
    lane_ftq      <= predict.record_ftq;
  end

  // a younger back-end redirect drops the pending record with its group
  assign pending_record  = pending_lanes != '0;
  assign record_allocate = pending_record && !backend_redirect;

  always_comb begin
    allocate_record = '0;
    pending_ftq = '0;
    for (int i = 0; i < DECODE_WIDTH; i++) begin
      if (pending_lanes[i]) begin
        allocate_record.offset   = lane_offset[i];
        allocate_record.straddle = lane_straddle[i];
        allocate_record.jalr     = lane_jalr[i];
        allocate_record.call     = lane_call[i];
        allocate_record.ret      = lane_return[i];
        pending_ftq              = lane_ftq[i];
      end
    end
    allocate_record.block       = record_entry.pc[TARGET_W-1:OFFSET_W];
    allocate_record.hist        = record_entry.hist;
    allocate_record.ras_pointer = record_entry.ras_pointer;
    allocate_record.ras_top     = record_entry.ras_top;
  end

  dgf_fetch_records u_records (
      .clk               (clk),
      .rst_n             (rst_n),
      .allocate          (record_allocate),
      .reserved          (pending_record),
      .allocate_record   (allocate_record),
      .write_index       (record_write_index),
      .full              (records_full),
      .allocate_index    (allocate_index),
      .resolve           (branch.valid && branch.record_valid),
      .resolve_index     (branch.record),
      .resolve_taken     (branch.taken),
      .resolve_target    (branch.target.addr[VADDR_W-1:1]),
      .mispredict        (branch.valid && branch.mispredict && branch.record_valid),
      .flush             (flush.valid),
      .commit            (commit.valid & commit.record),
      .read_record       (read_record),
      .train_available   (train_available),
      .train_read        (train_read),
      .train_data_valid  (train_data_valid),
      .train_taken       (train_taken),
      .train_mispredicted(train_mispredicted),
      .train_target      (train_target),
      .train_done        (t_writing && !w_item.from_decode)
  );

  // training: a record is read, waits in t for an array read slot, and writes the arrays from w
  // in the cycle after its read
  assign t_lookup = lookup_of(t_item.block, t_item.hist, !t_item.from_decode);
  assign w_lookup = lookup_of(w_item.block, w_item.hist, !w_item.from_decode);
  assign t_free_next = !t_valid || train_grant;
  assign fix_load = fix_valid && !a_issued && t_free_next;
  assign train_read = train_available && !a_issued && !fix_valid && t_free_next;

  // a waiting fix hurries the item ahead of it, so that jumps missed close together keep their fixes
  assign train_grant = t_valid && !any_redirect &&
      (!p0_wants || (t_wait == 2'(WaitLimit)) || t_item.from_decode || fix_valid);

  // a fix still waiting is kept and a newer one dropped, so a run of jumps missed one after
  // another is learned from the front and no jump loses its fix every time round
  assign fix_take = decode_redirect && (!fix_valid || fix_load);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_issued  <= 1'b0;
      t_valid   <= 1'b0;
      t_writing <= 1'b0;
      t_wait    <= '0;
      fix_valid <= 1'b0;
    end else begin
      a_issued  <= train_read;
      t_writing <= train_grant;
      if (train_data_valid || fix_load) t_valid <= 1'b1;
      else if (train_grant) t_valid <= 1'b0;
      if (!t_valid || train_grant) t_wait <= '0;
      else if (t_wait != 2'(WaitLimit)) t_wait <= t_wait + 1'b1;
      if (fix_take) fix_valid <= 1'b1;
      else if (fix_load) fix_valid <= 1'b0;
    end
  end

  logic t_clk;
  logic w_clk;
  logic fix_clk;

  dgf_clock_gate u_t_gate (
      .clk        (clk),
      .enable     (train_data_valid || fix_load),
      .test_enable(1'b0),
      .gated_clk  (t_clk)
  );

  dgf_clock_gate u_w_gate (
      .clk        (clk),
      .enable     (train_grant),
      .test_enable(1'b0),
      .gated_clk  (w_clk)
  );

  dgf_clock_gate u_fix_gate (
      .clk        (clk),
      .enable     (fix_take),
      .test_enable(1'b0),
      .gated_clk  (fix_clk)
  );

  always_ff @(posedge w_clk) w_item <= t_item;

  always_ff @(posedge t_clk) begin
    if (train_data_valid) begin
      t_item.from_decode <= 1'b0;
      t_item.remove <= 1'b0;
      t_item.block <= read_record.block;
      t_item.offset <= read_record.offset;
      t_item.straddle <= read_record.straddle;
      t_item.kind        <= !read_record.jalr ? KIND_COND : read_record.call ? KIND_INDIRECT_CALL :
          read_record.ret ? KIND_RETURN : KIND_INDIRECT;
      t_item.taken <= read_record.jalr || train_taken;
      t_item.target <= train_target;
      t_item.hist <= read_record.hist;
    end else if (fix_load) begin
      t_item.from_decode <= 1'b1;
      t_item.remove      <= fix_remove;
      t_item.block       <= fix_end[TARGET_W-1:OFFSET_W];
      t_item.offset      <= fix_end[OFFSET_W-1:0];
      t_item.straddle    <= fix_straddle;
      t_item.kind        <= fix_call ? KIND_CALL : KIND_JUMP;
      t_item.taken       <= !fix_remove;
      t_item.target      <= fix_target;
      t_item.hist        <= '0;
    end
  end

  // btb fix after a decode redirect. The jump's end is found from the registered link, which keeps
  // the subtraction off the path from decode.
  assign fix_end = fix_link - target_t'({fix_straddle, !fix_straddle});

  always_ff @(posedge fix_clk) begin
    fix_remove   <= !predict.redirect_taken;
    fix_call     <= predict.redirect_call;
    fix_straddle <= predict.redirect_straddle;
    fix_link     <= predict.redirect_link.addr[VADDR_W-1:1];
    fix_target   <= predict.redirect_pc.addr[VADDR_W-1:1];
  end

  dgf_fetch_train u_train (
      .item                (w_item),
      .lookup              (w_lookup),
      .replace_way         (replace_way),
      .btb_ways            (btb_ways),
      .bimodal_row         (bimodal_row),
      .tagged_rows         (tagged_rows),
      .indirect_entry      (indirect_entry),
      .btb_write           (btb_write_raw),
      .btb_write_ways      (btb_write_ways),
      .bimodal_write       (bimodal_write_raw),
      .bimodal_write_row   (bimodal_write_row),
      .tagged_write        (tagged_write_raw),
      .tagged_write_row    (tagged_write_row),
      .indirect_write      (indirect_write_raw),
      .indirect_write_entry(indirect_write_entry)
  );

  assign btb_write      = t_writing && btb_write_raw;
  assign bimodal_write  = t_writing && bimodal_write_raw;
  assign tagged_write   = {TABLES{t_writing}} & tagged_write_raw;
  assign indirect_write = t_writing && indirect_write_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replace_way <= '0;
    end else if (btb_write) begin
      replace_way <= replace_way + 1'b1;
    end
  end

  // the icache could take a block that the predictor has not made
  assign events.fetch_stall = started && ftq.ready && !ftq.valid;

  // committed jalr and returns, counted as their records train in order
  assign events.indirect_jump = train_data_valid && read_record.jalr && !read_record.ret;
  assign events.indirect_hit = events.indirect_jump && !train_mispredicted;
  assign events.return_jump = train_data_valid && read_record.ret;
  assign events.return_hit = events.return_jump && !train_mispredicted;

  // a gated block that goes on to p2
  assign events.filter_gated = p1_valid && p1_gated && !any_redirect && !p2_override;

  // micro-btb hits that choose p0's address, and p2's overrides
  assign events.ubtb_redirect = p1_ubtb_redirect && !any_redirect && !p2_override;
  assign events.ubtb_override = p2_override;

  // from a back-end redirect until decode takes the first packet of the new path
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      redirect_waiting <= 1'b0;
    end else if (started && backend_redirect) begin
      redirect_waiting <= 1'b1;
    end else if (predict.read_valid) begin
      redirect_waiting <= 1'b0;
    end
  end

  assign events.redirect_stall = started && (backend_redirect || redirect_waiting) &&
      !predict.read_valid;

endmodule
