module dgf_lsu
  import dgf_pkg::*;
  import dgf_lsu_pkg::*;
#(
    // the region map reaches the lsu only through the io flag of each tlb entry
    /* verilator lint_off UNUSEDPARAM */
    parameter logic [PADDR_W-1:0] MAIN0_BASE = MAIN0_BASE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN0_SIZE = MAIN0_SIZE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN1_BASE = MAIN1_BASE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN1_SIZE = MAIN1_SIZE_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    dgf_lsq_alloc_if.lsu   lsq_alloc,
    dgf_exec_if.pipe       exec_ld,
    dgf_exec_if.pipe       exec_sta,
    dgf_exec_if.pipe       exec_std,
    dgf_wb_if.source       wb_ld,
    dgf_wb_if.source       wb_ld_fp,
    dgf_wb_if.sink         wb_alu0,
    dgf_wb_if.sink         wb_alu1,
    dgf_wb_if.sink         wb_alubr,
    dgf_wb_if.sink         wb_shared,
    dgf_wb_if.sink         wb_fp0,
    dgf_wb_if.sink         wb_fp1,
    dgf_complete_if.source done_ld,
    dgf_complete_if.source done_st,
    dgf_wakeup_if.lsu      wakeup,
    dgf_dcache_if.lsu      dcache,
    dgf_tlb_if.tlb         dtlb,
    dgf_commit_if.sink     commit,
    dgf_branch_if.sink     branch,
    dgf_flush_if.sink      flush,
    dgf_fence_if.lsu       fence,
    dgf_csr_if.sink        csr,
    dgf_trace_if.lsu       trace,
    dgf_event_if.lsu       events
);


  // kill and commit
  logic kill_valid;
  logic [COMMIT_WIDTH-1:0] commit_load;
  logic [COMMIT_WIDTH-1:0] commit_store;

  assign kill_valid   = branch.valid && branch.mispredict;
  assign commit_load  = commit.valid & commit.load;
  assign commit_store = commit.valid & commit.store;

  // bypass: a result is taken from its write port in the cycle it is written
  xlen_t [NUM_INT_WB-1:0] int_results;
  xlen_t [ NUM_FP_WB-1:0] fp_results;

  assign int_results[IWB_ALU0]   = wb_alu0.data;
  assign int_results[IWB_ALU1]   = wb_alu1.data;
  assign int_results[IWB_ALUBR]  = wb_alubr.data;
  assign int_results[IWB_LD]     = wb_ld.data;
  assign int_results[IWB_SHARED] = wb_shared.data;
  assign fp_results[FWB_FP0]     = wb_fp0.data;
  assign fp_results[FWB_FP1]     = wb_fp1.data;
  assign fp_results[FWB_LD]      = wb_ld_fp.data;

  function automatic xlen_t int_result(logic [2:0] port, xlen_t [NUM_INT_WB-1:0] results);
    return (int'(port) < NUM_INT_WB) ? results[port] : '0;
  endfunction

  function automatic xlen_t fp_result(logic [2:0] port, xlen_t [NUM_FP_WB-1:0] results);
    return (int'(port) < NUM_FP_WB) ? results[port[1:0]] : '0;
  endfunction

  xlen_t ld_bypass;
  assign ld_bypass = int_result(exec_ld.src1_port, int_results);

  assign exec_ld.busy = 1'b0;
  assign exec_sta.busy = 1'b0;
  assign exec_std.busy = 1'b0;

  // translation context, one cycle late; every write to it flushes the pipeline, so no
  // access can see the old value
  priv_e ls_priv;
  logic ls_sum;
  logic ls_mxr;
  logic [3:0] satp_mode;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ls_priv   <= PRIV_M;
      ls_sum    <= 1'b0;
      ls_mxr    <= 1'b0;
      satp_mode <= 4'd0;
    end else begin
      ls_priv   <= csr.ls_priv;
      ls_sum    <= csr.sum;
      ls_mxr    <= csr.mxr;
      satp_mode <= csr.satp_mode;
    end
  end

  // dtlb: port 0 for loads, port 1 for store addresses
  logic [1:0] tlb_valid;
  logic [1:0][VPN_W-1:0] tlb_vpn;
  access_e [1:0] tlb_access;
  logic [1:0] tlb_dirty;
  logic [1:0] tlb_reread;
  logic [1:0] tlb_oldest;
  logic [1:0] tlb_hit;
  logic [1:0][PPN_W-1:0] tlb_ppn;
  logic [1:0] tlb_page_fault;
  logic [1:0] tlb_access_fault;
  // loads never ask for the dirty bit
  /* verilator lint_off UNUSEDSIGNAL */
  logic [1:0] tlb_dirty_needed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] tlb_io;
  logic load_fault_taken;
  logic store_fault_taken;
  logic miss_launch;
  logic miss_busy;

  assign tlb_access = {ACCESS_STORE, ACCESS_LOAD};
  assign tlb_dirty[0] = 1'b0;
  assign tlb_reread[0] = 1'b0;

  dgf_tlb #(
      .ENTRIES(32),
      .PORTS  (2),
      .MISSES (2)
  ) u_dtlb (
      .clk          (clk),
      .rst_n        (rst_n),
      .priv         (ls_priv),
      .sum          (ls_sum),
      .mxr          (ls_mxr),
      .satp_mode    (satp_mode),
      .lookup_valid (tlb_valid),
      .lookup_vpn   (tlb_vpn),
      .lookup_access(tlb_access),
      .lookup_dirty (tlb_dirty),
      .lookup_reread(tlb_reread),
      .lookup_oldest(tlb_oldest),
      .hit          (tlb_hit),
      .ppn          (tlb_ppn),
      .page_fault   (tlb_page_fault),
      .access_fault (tlb_access_fault),
      .dirty_needed (tlb_dirty_needed),
      .io           (tlb_io),
      .clear_fault  (flush.valid),
      .fault_taken  ({store_fault_taken, load_fault_taken}),
      .miss_launch  (miss_launch),
      .miss_busy    (miss_busy),
      .mmu          (dtlb)
  );

  // Walks in flight. The flag drops for one cycle after every answer, so the loads and stores
  // that wait retry even while the other miss is still out.
  logic walk_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) walk_pending <= 1'b0;
    else if (dtlb.resp_valid || dtlb.flush_all || dtlb.flush_vpn_valid) walk_pending <= 1'b0;
    else if (miss_launch || miss_busy) walk_pending <= 1'b1;
  end

  // load queue, store queue and load pipe wiring
  lq_fill_t fill;
  lq_update_t [1:0] lq_update;
  lq_replay_t replay;
  lq_payload_t replay_payload;
  logic replay_take;
  logic [2:0] pipe_valid;
  logic [2:0] pipe_hi;
  logic [2:0][LQ_IDX_W-1:0] pipe_lq;
  logic [LQ_IDX_W-1:0] completing_lq;
  logic completing_marked;
  logic mark_report;
  rob_id_t mark_rob;

  sq_id_t sq_head;
  sq_id_t frontier;
  logic sq_empty;
  logic data_event;
  logic [SQ_IDX_W-1:0] data_event_sq;
  logic [DW_W-1:0] search_dw;
  logic [7:0] search_lanes;
  sq_id_t search_sq;
  logic [SQ_DEPTH-1:0][7:0] search_match;
  logic [SQ_DEPTH-1:0][7:0] forward_match;
  logic [SQ_DEPTH-1:0] forward_below;
  logic [7:0] forward_lanes;
  xlen_t forward_data;
  logic forward_std;
  sq_id_t forward_std_sq;
  logic forward_atomic;
  sq_id_t forward_atomic_sq;
  logic report_valid;
  rob_id_t report_rob;
  uop_part_e report_part;
  logic report_taken;
  sq_atomic_t atomic;
  logic atomic_take;
  logic atomic_done;
  xlen_t atomic_value;
  sq_retry_t retry;
  logic retry_take;
  sq_sta_t sta_write;
  logic upper_fault;
  logic upper_page_fault;
  logic upper_io;
  logic upper_clean;
  logic [LQ_DEPTH-1:0] split_allowed;
  logic split_room;
  logic split_free;
  logic std_valid;
  xlen_t std_data;

  // store-set predictor
  logic [RENAME_WIDTH-1:0][SSIT_PC_W-1:0] lookup_pc;
  set_name_t [QUEUE_WRITES-1:0] load_name;
  set_name_t [QUEUE_WRITES-1:0] store_name;
  logic [LQ_IDX_W-1:0] named_query;
  logic named_valid;
  sq_id_t named_sq;
  logic [SQ_DEPTH-1:0] addr_known;
  logic [SQ_IDX_W-1:0] pred_query;
  logic pred_named;
  sq_id_t pred_sq;
  logic sta_known;
  logic [SQ_IDX_W-1:0] sta_known_sq;
  logic sta_searched;
  logic restore_valid;
  logic [SSID_W-1:0] restore_set;
  sq_id_t restore_sq;
  logic search_hit;
  lq_id_t search_hit_lq;
  logic [SSIT_IDX_W-1:0] marking_store_index;
  logic set_wait_event;
  logic data_wait_event;
  logic [2:0] commit_held_set;
  logic [2:0] commit_held_data;

  always_comb begin
    for (int slot = 0; slot < RENAME_WIDTH; slot++)
    lookup_pc[slot] = lsq_alloc.op[slot].m.pc.addr[SSIT_PC_W:1];
  end

  // the oldest load that a store has marked, and the store that marked it
  typedef struct packed {
    logic                  valid;
    lq_id_t                lq;
    logic [SSIT_IDX_W-1:0] store;
  } violation_t;

  violation_t violation;
  violation_t found;
  logic violation_kept;

  // the search result is taken a cycle late, which keeps the queue search off the kill compare
  always_ff @(posedge clk) begin
    if (!rst_n) found.valid <= 1'b0;
    else found.valid <= sta_searched && search_hit && !flush.valid;
    found.lq    <= search_hit_lq;
    found.store <= marking_store_index;
  end

  assign violation_kept = violation.valid && !(kill_valid && !lq_before(violation.lq, branch.lq));

  always_ff @(posedge clk) begin
    if (!rst_n || flush.valid) begin
      violation.valid <= 1'b0;
    end else if (found.valid && (!violation_kept || lq_before(found.lq, violation.lq))) begin
      violation <= found;
    end else if (!violation_kept) begin
      violation.valid <= 1'b0;
    end
  end

  dgf_lsu_storeset u_storeset (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_load      (lsq_alloc.ld_valid),
      .lookup_store     (lsq_alloc.st_valid),
      .lookup_pc        (lookup_pc),
      .next_lq          (lsq_alloc.next_lq),
      .next_sq          (lsq_alloc.next_sq),
      .kill_valid       (kill_valid),
      .kill_lq          (branch.lq),
      .kill_sq          (branch.sq),
      .flush            (flush.valid),
      .commit_valid     (commit.valid),
      .sta_known        (sta_known),
      .sta_known_sq     (sta_known_sq),
      .restore_valid    (restore_valid),
      .restore_set      (restore_set),
      .restore_sq       (restore_sq),
      .train_valid      (flush.valid && flush.replay && violation.valid),
      .train_load_pc    (flush.pc.addr[SSIT_PC_W:1]),
      .train_store_index(violation.store),
      .store_index_sq   (sta_known_sq),
      .store_index      (marking_store_index),
      .load_name        (load_name),
      .store_name       (store_name)
  );

  // head unit
  logic head_idle;
  logic head_answer;
  logic head_error;
  logic [LQ_IDX_W-1:0] head_lq;
  xlen_t head_value;
  head_start_t head_start;
  logic head_consumed;
  logic atomic_start;
  logic atomic_pass;
  rob_id_t atomic_rob;
  preg_t atomic_pdst;
  logic atomic_pdst_valid;
  logic atomic_word;
  xlen_t atomic_tval;
  logic head_sc_fail;

  // store address pipe
  logic sta_search_valid;
  logic [PAGE_OFFSET_W-4:0] sta_key;
  logic [7:0] sta_lanes;
  logic [7:0] sta_hi_lanes;
  sq_id_t sta_sq;
  logic [SQ_IDX_W-1:0] upper_query;
  logic sa2_complete;
  rob_id_t sa2_rob;
  logic sa2_fault;
  exc_cause_e sa2_cause;
  xlen_t sa2_tval;

  dgf_lsu_sta u_sta (
      .clk             (clk),
      .rst_n           (rst_n),
      .exec            (exec_sta),
      .int_results     (int_results),
      .ls_priv         (ls_priv),
      .satp_mode       (satp_mode),
      .kill_valid      (kill_valid),
      .kill_sq         (branch.sq),
      .flush           (flush.valid),
      .head_valid      (commit.head_valid),
      .head            (commit.head),
      .retry           (retry),
      .retry_take      (retry_take),
      .sq_head         (sq_head),
      .pred_query      (pred_query),
      .pred_named      (pred_named),
      .pred_sq         (pred_sq),
      .addr_known      (addr_known),
      .upper_query     (upper_query),
      .upper_fault     (upper_fault),
      .upper_page_fault(upper_page_fault),
      .upper_io        (upper_io),
      .upper_clean     (upper_clean),
      .tlb_valid       (tlb_valid[1]),
      .tlb_vpn         (tlb_vpn[1]),
      .tlb_dirty       (tlb_dirty[1]),
      .tlb_reread      (tlb_reread[1]),
      .tlb_oldest      (tlb_oldest[1]),
      .tlb_hit         (tlb_hit[1]),
      .tlb_ppn         (tlb_ppn[1]),
      .tlb_page_fault  (tlb_page_fault[1]),
      .tlb_access_fault(tlb_access_fault[1]),
      .tlb_dirty_needed(tlb_dirty_needed[1]),
      .tlb_io          (tlb_io[1]),
      .tlb_fault_taken (store_fault_taken),
      .mark_report     (mark_report),
      .sta_write       (sta_write),
      .search_valid    (sta_search_valid),
      .search_key      (sta_key),
      .search_lanes    (sta_lanes),
      .search_hi_lanes (sta_hi_lanes),
      .search_sq       (sta_sq),
      .searched        (sta_searched),
      .known           (sta_known),
      .known_sq        (sta_known_sq),
      .complete        (sa2_complete),
      .complete_rob    (sa2_rob),
      .complete_fault  (sa2_fault),
      .complete_cause  (sa2_cause),
      .complete_tval   (sa2_tval)
  );

  dgf_lsu_lq u_lq (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (lsq_alloc.ld_valid),
      .next_lq          (lsq_alloc.next_lq),
      .lq_free          (lsq_alloc.lq_free),
      .commit_load      (commit_load),
      .head_valid       (commit.head_valid),
      .head             (commit.head),
      .kill_valid       (kill_valid),
      .kill_lq          (branch.lq),
      .flush            (flush.valid),
      .fill             (fill),
      .update           (lq_update),
      .held_set         (set_wait_event),
      .held_data        (data_wait_event),
      .commit_held_set  (commit_held_set),
      .commit_held_data (commit_held_data),
      .set_write        (load_name),
      .named_query      (named_query),
      .named_valid      (named_valid),
      .named_sq         (named_sq),
      .sta_known        (sta_known),
      .sta_known_sq     (sta_known_sq),
      .frontier         (frontier),
      .sq_head          (sq_head),
      .data_event       (data_event),
      .data_event_sq    (data_event_sq),
      .refill_valid     (dcache.refill_valid),
      .refill_mshr      (dcache.refill_mshr),
      .refill_error     (dcache.refill_error),
      .walk_pending     (walk_pending),
      .head_idle        (head_idle),
      .head_answer      (head_answer),
      .head_answer_error(head_error),
      .head_answer_lq   (head_lq),
      .replay           (replay),
      .replay_payload   (replay_payload),
      .replay_take      (replay_take),
      .split_allowed    (split_allowed),
      .split_room       (split_room),
      .split_free       (split_free),
      .search_valid     (sta_search_valid),
      .search_key       (sta_key),
      .search_lanes     (sta_lanes),
      .search_hi_lanes  (sta_hi_lanes),
      .search_sq        (sta_sq),
      .pipe_valid       (pipe_valid),
      .pipe_hi          (pipe_hi),
      .pipe_lq          (pipe_lq),
      .mark_report      (mark_report),
      .mark_rob         (mark_rob),
      .search_hit       (search_hit),
      .search_hit_lq    (search_hit_lq),
      .completing_lq    (completing_lq),
      .completing_marked(completing_marked)
  );

  dgf_lsu_sq u_sq (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc_valid      (lsq_alloc.st_valid),
      .next_sq          (lsq_alloc.next_sq),
      .sq_free          (lsq_alloc.sq_free),
      .commit_store     (commit_store),
      .head_valid       (commit.head_valid),
      .head             (commit.head),
      .kill_valid       (kill_valid),
      .kill_sq          (branch.sq),
      .flush            (flush.valid),
      .sta              (sta_write),
      .std_valid        (std_valid),
      .std_sq           (exec_std.uop.sq.idx),
      .std_data         (std_data),
      .std_rob          (exec_std.uop.rob),
      .data_event       (data_event),
      .data_event_sq    (data_event_sq),
      .set_write        (store_name),
      .sta_known        (sta_known),
      .sta_known_sq     (sta_known_sq),
      .pred_query       (pred_query),
      .pred_named       (pred_named),
      .pred_sq          (pred_sq),
      .addr_known       (addr_known),
      .restore_valid    (restore_valid),
      .restore_set      (restore_set),
      .restore_sq       (restore_sq),
      .walk_pending     (walk_pending),
      .retry_take       (retry_take),
      .retry            (retry),
      .upper_query      (upper_query),
      .upper_fault      (upper_fault),
      .upper_page_fault (upper_page_fault),
      .upper_io         (upper_io),
      .upper_clean      (upper_clean),
      .search_dw        (search_dw),
      .search_lanes     (search_lanes),
      .search_sq        (search_sq),
      .search_match     (search_match),
      .forward_match    (forward_match),
      .forward_below    (forward_below),
      .forward_lanes    (forward_lanes),
      .forward_data     (forward_data),
      .forward_std      (forward_std),
      .forward_std_sq   (forward_std_sq),
      .forward_atomic   (forward_atomic),
      .forward_atomic_sq(forward_atomic_sq),
      .sq_head          (sq_head),
      .frontier         (frontier),
      .empty            (sq_empty),
      .report_valid     (report_valid),
      .report_rob       (report_rob),
      .report_part      (report_part),
      .report_taken     (report_taken),
      .atomic           (atomic),
      .atomic_take      (atomic_start),
      .atomic_done      (atomic_done),
      .atomic_sc_fail   (head_sc_fail),
      .atomic_value     (atomic_value),
      .store_valid      (dcache.store_valid),
      .store_ready      (dcache.store_ready),
      .store_paddr      (dcache.store_paddr),
      .store_data       (dcache.store_data),
      .store_mask       (dcache.store_mask),
      .store_uncached   (dcache.store_uncached),
      .store_id         (dcache.store_id),
      .store_done       (dcache.store_done),
      .store_done_id    (dcache.store_done_id),
      .trace_valid      (trace.store_valid),
      .trace_paddr      (trace.store_paddr),
      .trace_data       (trace.store_data),
      .trace_size       (trace.store_size)
  );

  logic load_done_valid;
  rob_id_t load_done_rob;
  uop_part_e load_done_part;
  exc_t load_done_exc;
  xlen_t load_done_tval;
  logic load_done_replay;
  logic wb_int;
  logic wb_fp;
  preg_t wb_pdst;
  xlen_t wb_data;

  dgf_lsu_load u_load (
      .clk(clk),
      .rst_n(rst_n),
      .exec_ld(exec_ld),
      .bypass_data(ld_bypass),
      .ls_priv(ls_priv),
      .satp_mode(satp_mode),
      .kill_valid(kill_valid),
      .kill_lq(branch.lq),
      .flush(flush.valid),
      .replay(replay),
      .replay_payload(replay_payload),
      .replay_take(replay_take),
      .atomic_pass(atomic_pass),
      .atomic_rob(atomic_rob),
      .atomic_pdst(atomic_pdst),
      .atomic_pdst_valid(atomic_pdst_valid),
      .atomic_word(atomic_word),
      .atomic_error(head_error),
      .atomic_tval(atomic_tval),
      .atomic_take(atomic_take),
      .announce(wakeup.replay_announce),
      .announce_pdst(wakeup.replay_pdst),
      .announce_pdst_valid(wakeup.replay_pdst_valid),
      .announce_fp(wakeup.replay_fp),
      .tlb_valid(tlb_valid[0]),
      .tlb_vpn(tlb_vpn[0]),
      .tlb_hit(tlb_hit[0]),
      .tlb_ppn(tlb_ppn[0]),
      .tlb_page_fault(tlb_page_fault[0]),
      .tlb_access_fault(tlb_access_fault[0]),
      .tlb_io(tlb_io[0]),
      .tlb_fault_taken(load_fault_taken),
      .tlb_oldest(tlb_oldest[0]),
      .dc_valid(dcache.load_valid),
      .dc_index(dcache.load_index),
      .dc_id(dcache.load_id),
      .dc_pc_hash(dcache.load_pc_hash),
      .dc_ptag(dcache.load_ptag),
      .dc_kill(dcache.load_kill),
      .dc_hit(dcache.load_hit),
      .dc_miss(dcache.load_miss),
      .dc_nack(dcache.load_nack),
      .dc_mshr(dcache.load_mshr),
      .dc_data(dcache.load_data),
      .refill_valid(dcache.refill_valid),
      .refill_mshr(dcache.refill_mshr),
      .search_dw(search_dw),
      .search_lanes(search_lanes),
      .search_sq(search_sq),
      .search_match(search_match),
      .forward_match(forward_match),
      .forward_below(forward_below),
      .forward_lanes(forward_lanes),
      .forward_data(forward_data),
      .forward_std(forward_std),
      .forward_std_sq(forward_std_sq),
      .forward_atomic(forward_atomic),
      .forward_atomic_sq(forward_atomic_sq),
      .sq_head(sq_head),
      .named_query(named_query),
      .named_valid(named_valid),
      .named_sq(named_sq),
      .addr_known(addr_known),
      .sta_known(sta_known),
      .sta_known_sq(sta_known_sq),
      .set_wait_event(set_wait_event),
      .data_wait_event(data_wait_event),
      .head_valid(commit.head_valid),
      .head(commit.head),
      .head_idle(head_idle),
      .fill(fill),
      .update(lq_update),
      .pipe_valid(pipe_valid),
      .pipe_hi(pipe_hi),
      .pipe_lq(pipe_lq),
      .completing_lq(completing_lq),
      .completing_marked(completing_marked),
      .split_allowed(split_allowed),
      .split_room(split_room),
      .split_free(split_free),
      .head_start(head_start),
      .head_data(head_value),
      .head_consumed(head_consumed),
      .atomic_done(atomic_done),
      .load_cancel(wakeup.load_cancel),
      .load_cancel_pdst(wakeup.load_cancel_pdst),
      .load_cancel_fp(wakeup.load_cancel_fp),
      .wb_int(wb_int),
      .wb_fp(wb_fp),
      .wb_pdst(wb_pdst),
      .wb_data(wb_data),
      .done_valid(load_done_valid),
      .done_rob(load_done_rob),
      .done_part(load_done_part),
      .done_exc(load_done_exc),
      .done_tval(load_done_tval),
      .done_replay(load_done_replay)
  );

  // the write port is a stage after DC3, which is where issue expects the
  // result: four cycles after the load's wakeup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_ld.valid    <= 1'b0;
      wb_ld_fp.valid <= 1'b0;
    end else begin
      wb_ld.valid    <= wb_int;
      wb_ld_fp.valid <= wb_fp;
    end
  end

  always_ff @(posedge clk) begin
    wb_ld.pdst    <= wb_pdst;
    wb_ld.data    <= wb_data;
    wb_ld_fp.pdst <= wb_pdst;
    wb_ld_fp.data <= wb_data;
  end

  // store data

  assign std_data = !exec_std.src2_bypass ? exec_std.src2 : exec_std.uop.psrc2_fp ? fp_result(
      exec_std.src2_port, fp_results
  ) : int_result(
      exec_std.src2_port, int_results
  );
  assign std_valid = exec_std.valid && !store_dies(
      exec_std.uop.sq, kill_valid, branch.sq, flush.valid
  );

  // completions: a load to refetch first, then the address pass, then owed reports
  logic report_on_st;
  logic report_on_ld;

  assign report_on_st = report_valid && !mark_report && !sa2_complete;
  assign report_on_ld = report_valid && !report_on_st && !load_done_valid;
  assign report_taken = report_on_st || report_on_ld;

  always_comb begin
    done_st.valid  = 1'b0;
    done_st.rob    = report_rob;
    done_st.part   = report_part;
    done_st.exc    = '{valid: 1'b0, cause: EXC_STORE_ACCESS};
    done_st.tval   = '0;
    done_st.fflags = '0;
    done_st.replay = 1'b0;
    done_st.taken  = 1'b0;
    if (mark_report) begin
      done_st.valid  = 1'b1;
      done_st.rob    = mark_rob;
      done_st.part   = UOP_MAIN;
      done_st.replay = 1'b1;
    end else if (sa2_complete) begin
      done_st.valid = 1'b1;
      done_st.rob   = sa2_rob;
      done_st.part  = UOP_STA;
      done_st.exc   = '{valid: sa2_fault, cause: sa2_cause};
      done_st.tval  = sa2_tval;
    end else if (report_on_st) begin
      done_st.valid = 1'b1;
    end
  end

  // completions leave with the write port's stage, so a load never completes
  // before its register is written
  always_ff @(posedge clk) begin
    if (!rst_n) done_ld.valid <= 1'b0;
    else done_ld.valid <= load_done_valid || report_on_ld;
  end

  always_ff @(posedge clk) begin
    done_ld.rob    <= load_done_valid ? load_done_rob : report_rob;
    done_ld.part   <= load_done_valid ? load_done_part : report_part;
    done_ld.exc    <= load_done_valid ? load_done_exc : '{valid: 1'b0, cause: EXC_LOAD_ACCESS};
    done_ld.tval   <= load_done_tval;
    done_ld.replay <= load_done_valid && load_done_replay;
  end

  assign done_ld.fflags = '0;
  assign done_ld.taken  = 1'b0;

  dgf_lsu_head u_head (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush.valid),
      .start            (head_start),
      .idle             (head_idle),
      .answer           (head_answer),
      .answer_error     (head_error),
      .answer_lq        (head_lq),
      .answer_value     (head_value),
      .consumed         (head_consumed),
      .atomic           (atomic),
      .atomic_start     (atomic_start),
      .atomic_pass      (atomic_pass),
      .atomic_take      (atomic_take),
      .atomic_rob       (atomic_rob),
      .atomic_pdst      (atomic_pdst),
      .atomic_pdst_valid(atomic_pdst_valid),
      .atomic_word      (atomic_word),
      .atomic_tval      (atomic_tval),
      .atomic_sc_fail   (head_sc_fail),
      .atomic_value     (atomic_value),
      .dirty_start      (retry_take && retry.ask_dirty),
      .commit_first     (commit.valid[0]),
      .side_effect      (fence.side_effect_pending),
      .dc_valid         (dcache.head_valid),
      .dc_ready         (dcache.head_ready),
      .dc_io_load       (dcache.head_io_load),
      .dc_amo           (dcache.head_amo),
      .dc_word          (dcache.head_word),
      .dc_paddr         (dcache.head_paddr),
      .dc_size          (dcache.head_size),
      .dc_data          (dcache.head_data),
      .dc_resp_valid    (dcache.head_resp_valid),
      .dc_resp_error    (dcache.head_resp_error),
      .dc_resp_sc_fail  (dcache.head_resp_sc_fail),
      .dc_resp_data     (dcache.head_resp_data)
  );

  assign dcache.clear_reservation = fence.clear_reservation;
  assign fence.sq_empty = sq_empty;

  // events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.dtlb_miss   <= 1'b0;
      events.load_replay <= 1'b0;
    end else begin
      events.dtlb_miss   <= miss_launch;
      events.load_replay <= replay_take;
    end
  end

  // memory ordering events; up to four held loads commit in a cycle and leave one a cycle
  localparam int HeldCountW = LQ_IDX_W + 1;

  logic [HeldCountW-1:0] set_held_owed;
  logic [HeldCountW-1:0] data_held_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.order_violation <= 1'b0;
      events.store_set_wait  <= 1'b0;
      events.store_data_wait <= 1'b0;
      set_held_owed          <= '0;
      data_held_owed         <= '0;
    end else begin
      events.order_violation <= flush.valid && flush.replay;
      events.store_set_wait <= (set_held_owed != '0);
      events.store_data_wait <= (data_held_owed != '0);
      set_held_owed <= set_held_owed + HeldCountW'(commit_held_set) - HeldCountW'(set_held_owed != '0);
      data_held_owed <= data_held_owed + HeldCountW'(commit_held_data) -
          HeldCountW'(data_held_owed != '0);
    end
  end

endmodule
