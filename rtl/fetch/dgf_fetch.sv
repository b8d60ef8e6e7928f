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

  // history of the resolving branch's record
  hist_t resolve_hist;
  logic [1:0] resolve_end;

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
  logic p1_indirect_hit;
  logic p1_hit;
  offset_t p1_exit;
  kind_e p1_kind;
  target_t p1_target;
  logic p1_straddle;
  logic [SLOTS-1:0] p1_settled;

  // branch-free filter
  logic filter_hit;
  logic fence_request;
  logic filter_hold;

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
  logic [SLOTS-1:0] p2_settled_slots;
  logic p2_settled;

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
  logic record_pending;
  ftq_idx_t pending_ftq;
  ftq_idx_t entry_read_ftq;
  logic records_full;
  brq_idx_t allocate_index;
  logic train_available;
  logic train_quiet;
  logic train_read;
  logic train_data_valid;
  logic train_data_quiet;
  logic train_taken;
  logic train_mispredicted;
  target_t train_target;
  record_t read_record;

  // training stage
  lookup_t t_lookup;
  logic [BTB_SET_W-1:0] btb_write_set;
  logic [BIMODAL_SET_W-1:0] bimodal_write_set;
  logic [TABLES-1:0][TAGGED_SET_W-1:0] tagged_write_set;
  logic [INDIRECT_SET_W-1:0] indirect_write_set;
  logic train_grant;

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


  assign mispredict_hist = branch.taken ? push_history(
      resolve_hist, TARGET_W'(resolve_end), branch.target.addr[VADDR_W-1:1]
  ) : resolve_hist;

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
      .btb_write_set       (btb_write_set),
      .btb_write_ways      (btb_write_ways),
      .bimodal_write       (bimodal_write),
      .bimodal_write_set   (bimodal_write_set),
      .bimodal_write_row   (bimodal_write_row),
      .tagged_write        (tagged_write),
      .tagged_write_set    (tagged_write_set),
      .tagged_write_row    (tagged_write_row),
      .indirect_write      (indirect_write),
      .indirect_write_set  (indirect_write_set),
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

  // p1: the block's exit and target
  dgf_fetch_resolve u_resolve (
      .block_start   (p1_pc.addr[VADDR_W-1:1]),
      .gated         (p1_gated),
      .lookup        (p1_lookup),
      .indirect_entry(indirect_entry),
      .btb_ways      (btb_ways),
      .bimodal_row   (bimodal_row),
      .tagged_rows   (tagged_rows),
      .hit           (p1_hit),
      .exit_offset   (p1_exit),
      .kind          (p1_kind),
      .target        (p1_target),
      .straddle      (p1_straddle),
      .indirect_hit  (p1_indirect_hit),
      .settled       (p1_settled)
  );

  // branch-free filter
  // fence.i and sfence.vma can put other code at a block address, and decode still releases blocks
  // fetched before them until the back end redirects fetch, so the filter stays empty until then
  assign fence_request = fence.icache_invalidate_request || fence.sfence_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filter_hold <= 1'b0;
    end else if (fence_request) begin
      filter_hold <= 1'b1;
    end else if (backend_redirect) begin
      filter_hold <= 1'b0;
    end
  end

  // the released block's upper address bits come from the record port when no record is written,
  // since a read port of their own would cost more than the filter, and without them the filter
  // removes by the lower bits alone and inserts nothing
  assign entry_read_ftq = record_pending ? pending_ftq : release_ftq_q;

  dgf_fetch_filter u_filter (
      .clk(clk),
      .rst_n(rst_n),
      .lookup_block(next_pc_q.addr[VADDR_W-1:FETCH_OFFSET_W]),
      .hit(filter_hit),
      .insert      (release_valid_q && !release_has_branch_q &&
                    (release_entry.pc[OFFSET_W-1:0] == '0) &&
                    release_entry.pred_valid && !release_entry.pred_taken),
      .remove(release_valid_q && release_has_branch_q),
      .update_block({
        record_entry.pc[TARGET_W-1:OFFSET_W+FILTER_BLOCK_W],
        release_entry.pc[OFFSET_W+FILTER_BLOCK_W-1:OFFSET_W]
      }),
      .update_whole(!record_pending),
      // a commit flush can change translation without sfence.vma (trap, xret, satp write), and
      // decode releases nothing from its cycle on, so one cycle of clear is enough
      .clear(fence_request || filter_hold || flush.valid)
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
      p2_settled_slots   <= p1_settled;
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

  // a taken conditional exit whose record, when resolved as predicted, trains nothing
  assign p2_settled = !p2_stub && p2_hit && !p2_straddle && (p2_kind == KIND_COND) &&
      p2_settled_slots[p2_exit];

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
    prediction.settled     = p2_settled;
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
      .record_ftq      (entry_read_ftq),
      .record_entry    (record_entry),
      .ftq             (ftq)
  );

  assign predict.pred_target = pc_of(prediction_read_target);

  // branch records
  always_comb begin
    for (int i = 0; i < DECODE_WIDTH; i++) begin
      predict.record_ready[i] = !records_full && rst_n;
      predict.record_idx[i]   = allocate_index;
    end
  end

  dgf_fetch_records u_records (
      .clk               (clk),
      .rst_n             (rst_n),
      .cancel            (backend_redirect),
      .record_valid      (predict.record_valid),
      .record_offset     (predict.record_offset),
      .record_straddle   (predict.record_straddle),
      .record_jalr       (predict.record_jalr),
      .record_call       (predict.record_call),
      .record_return     (predict.record_return),
      .record_ftq        (predict.record_ftq),
      .pending_valid     (record_pending),
      .pending_ftq       (pending_ftq),
      .pending_entry     (record_entry),
      .full              (records_full),
      .allocate_index    (allocate_index),
      .resolve_hist      (resolve_hist),
      .resolve_end       (resolve_end),
      .resolve           (branch.valid && branch.record_valid),
      .resolve_index     (branch.record),
      .resolve_taken     (branch.taken),
      .resolve_target    (branch.target.addr[VADDR_W-1:1]),
      .mispredict        (branch.valid && branch.mispredict && branch.record_valid),
      .flush             (flush.valid),
      .commit            (commit.valid & commit.record),
      .read_record       (read_record),
      .train_available   (train_available),
      .train_quiet       (train_quiet),
      .train_read        (train_read),
      .train_data_valid  (train_data_valid),
      .train_data_quiet  (train_data_quiet),
      .train_taken       (train_taken),
      .train_mispredicted(train_mispredicted),
      .train_target      (train_target)
  );

  // training
  dgf_fetch_update u_update (
      .clk                 (clk),
      .rst_n               (rst_n),
      .any_redirect        (any_redirect),
      .p0_wants            (p0_wants),
      .fetch_ahead         (used >= ftq_pointer_t'(FTQ_DEPTH / 2)),
      .train_grant         (train_grant),
      .read_lookup         (t_lookup),
      .train_available     (train_available),
      .train_quiet         (train_quiet),
      .train_read          (train_read),
      .record_valid        (train_data_valid),
      .record_quiet        (train_data_quiet),
      .record              (read_record),
      .record_taken        (train_taken),
      .record_target       (train_target),
      .redirect            (decode_redirect),
      .redirect_taken      (predict.redirect_taken),
      .redirect_call       (predict.redirect_call),
      .redirect_straddle   (predict.redirect_straddle),
      .redirect_link       (predict.redirect_link.addr[VADDR_W-1:1]),
      .redirect_target     (predict.redirect_pc.addr[VADDR_W-1:1]),
      .btb_ways            (btb_ways),
      .bimodal_row         (bimodal_row),
      .tagged_rows         (tagged_rows),
      .indirect_entry      (indirect_entry),
      .btb_write_set       (btb_write_set),
      .bimodal_write_set   (bimodal_write_set),
      .tagged_write_set    (tagged_write_set),
      .indirect_write_set  (indirect_write_set),
      .btb_write           (btb_write),
      .btb_write_ways      (btb_write_ways),
      .bimodal_write       (bimodal_write),
      .bimodal_write_row   (bimodal_write_row),
      .tagged_write        (tagged_write),
      .tagged_write_row    (tagged_write_row),
      .indirect_write      (indirect_write),
      .indirect_write_entry(indirect_write_entry)
  );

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
