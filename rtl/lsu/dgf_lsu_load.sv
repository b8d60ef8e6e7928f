module dgf_lsu_load
  import dgf_pkg::*;
  import dgf_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

          dgf_exec_if.pipe exec_ld,
    input xlen_t           bypass_data,

    // translation context
    input priv_e       ls_priv,
    input logic  [3:0] satp_mode,

    // kill
    input logic   kill_valid,
    input lq_id_t kill_lq,
    input logic   flush,

    // replays and atomic results take the pipe one cycle after announcing
    input  lq_replay_t  replay,
    input  lq_payload_t replay_payload,
    output logic        replay_take,
    input  logic        atomic_pass,
    input  rob_id_t     atomic_rob,
    input  preg_t       atomic_pdst,
    input  logic        atomic_pdst_valid,
    input  logic        atomic_word,
    input  logic        atomic_error,
    input  xlen_t       atomic_tval,
    output logic        atomic_take,
    output logic        announce,
    output preg_t       announce_pdst,
    output logic        announce_pdst_valid,
    output logic        announce_fp,

    // dtlb port
    output logic             tlb_valid,
    output logic [VPN_W-1:0] tlb_vpn,
    input  logic             tlb_hit,
    input  logic [PPN_W-1:0] tlb_ppn,
    input  logic             tlb_page_fault,
    input  logic             tlb_access_fault,
    input  logic             tlb_io,
    output logic             tlb_fault_taken,
    output logic             tlb_oldest,

    // d-cache load port
    output logic                            dc_valid,
    output logic  [      PAGE_OFFSET_W-1:0] dc_index,
    output logic  [           LQ_IDX_W-1:0] dc_id,
    output logic  [                    7:0] dc_pc_hash,
    output logic  [PADDR_W-1:PAGE_OFFSET_W] dc_ptag,
    output logic                            dc_kill,
    input  logic                            dc_hit,
    input  logic                            dc_miss,
    input  logic                            dc_nack,
    input  logic  [          DC_MSHR_W-1:0] dc_mshr,
    input  xlen_t                           dc_data,
    input  logic                            refill_valid,
    input  logic  [          DC_MSHR_W-1:0] refill_mshr,

    // store queue
    output logic   [    DW_W-1:0]      search_dw,
    output logic   [         7:0]      search_lanes,
    output sq_id_t                     search_sq,
    input  logic   [SQ_DEPTH-1:0][7:0] search_match,
    output logic   [SQ_DEPTH-1:0][7:0] forward_match,
    output logic   [SQ_DEPTH-1:0]      forward_below,
    input  logic   [         7:0]      forward_lanes,
    input  xlen_t                      forward_data,
    input  logic                       forward_std,
    input  sq_id_t                     forward_std_sq,
    input  logic                       forward_atomic,
    input  sq_id_t                     forward_atomic_sq,
    input  sq_id_t                     sq_head,

    // named store of the load in AG, and the store addresses known
    output logic   [LQ_IDX_W-1:0] named_query,
    input  logic                  named_valid,
    input  sq_id_t                named_sq,
    input  logic   [SQ_DEPTH-1:0] addr_known,
    input  logic                  sta_known,
    input  logic   [SQ_IDX_W-1:0] sta_known_sq,
    output logic                  set_wait_event,
    output logic                  data_wait_event,

    // rob head
    input logic    head_valid,
    input rob_id_t head,
    input logic    head_idle,

    // load queue
    output lq_fill_t                                fill,
    output lq_update_t [         1:0]               update,
    output logic       [         2:0]               pipe_valid,
    output logic       [         2:0]               pipe_hi,
    output logic       [         2:0][LQ_IDX_W-1:0] pipe_lq,
    output logic       [LQ_IDX_W-1:0]               completing_lq,
    input  logic                                    completing_marked,
    input  logic       [LQ_DEPTH-1:0]               split_allowed,
    output logic                                    split_room,
    output logic                                    split_free,

    // head unit
    output head_start_t head_start,
    input  xlen_t       head_data,
    output logic        head_consumed,
    output logic        atomic_done,

    // results
    output logic      load_cancel,
    output preg_t     load_cancel_pdst,
    output logic      load_cancel_fp,
    output logic      wb_int,
    output logic      wb_fp,
    output preg_t     wb_pdst,
    output xlen_t     wb_data,
    output logic      done_valid,
    output rob_id_t   done_rob,
    output uop_part_e done_part,
    output exc_t      done_exc,
    output xlen_t     done_tval,
    output logic      done_replay
);


  typedef struct packed {
    logic                       valid;
    pass_e                      pass;
    logic                       woken;
    logic                       held;
    logic                       first;
    lq_id_t                     lq;
    sq_id_t                     sq;
    rob_id_t                    rob;
    preg_t                      pdst;
    logic                       pdst_valid;
    logic                       pdst_fp;
    mem_size_e                  size;
    logic                       unsigned_load;
    logic                       lr;
    logic [7:0]                 pc_hash;
    logic [VADDR_W-1:0]         vaddr;
    logic [VADDR_W-1:0] access;
    logic [7:0]                 lanes;
    logic                       bad;
    exc_cause_e                 cause;
    xlen_t                      tval;
  } stage_t;

  // what DC1 decided
  typedef struct packed {
    logic       fault;
    logic       sleep;
    load_wait_e reason;
    logic       head_op;
    logic       started;
  } verdict_t;

  function automatic logic translated(pass_e pass);
    return (pass == PASS_NORMAL) || (pass == PASS_SPLIT_HI);
  endfunction

  // the first half of a split load to run, whose result waits in a buffer for the other one
  function automatic logic first_half(pass_e pass, logic held, logic [2:0] offset, mem_size_e size);
    return translated(pass) && crosses(offset, size) && !held;
  endfunction

  function automatic logic dies(pass_e pass, lq_id_t lq, logic kill_now, lq_id_t kill_id,
                                logic flush_now);
    return flush_now || (kill_now && (pass != PASS_ATOMIC) && !lq_before(lq, kill_id));
  endfunction

  // announce: the atomic result first, then load queue replays
  stage_t pending_q;
  stage_t pending;

  assign atomic_take = atomic_pass && !flush;
  assign replay_take = replay.valid && !atomic_pass && !dies(
      PASS_NORMAL, replay.lq, kill_valid, kill_lq, flush
  );
  assign announce = atomic_take || replay_take;
  assign announce_pdst = atomic_pass ? atomic_pdst : replay.pdst;
  assign announce_pdst_valid = atomic_pass ? (atomic_pdst_valid && !atomic_error) : replay.woken;
  assign announce_fp = !atomic_pass && replay.pdst_fp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q.valid <= 1'b0;
    end else begin
      pending_q.valid <= announce;
    end
    pending_q.first         <= 1'b0;
    pending_q.held          <= replay.held && !atomic_pass;
    pending_q.bad           <= 1'b0;
    pending_q.cause         <= EXC_STORE_ACCESS;
    pending_q.tval          <= atomic_tval;
    pending_q.lq            <= replay.lq;
    pending_q.sq            <= '0;
    pending_q.rob           <= atomic_rob;
    pending_q.size          <= atomic_word ? SIZE_W : SIZE_D;
    pending_q.unsigned_load <= 1'b0;
    pending_q.lr            <= 1'b0;
    pending_q.pc_hash       <= '0;
    pending_q.vaddr         <= '0;
    if (atomic_pass) begin
      pending_q.pass       <= PASS_ATOMIC;
      pending_q.bad        <= atomic_error;
      pending_q.woken      <= atomic_pdst_valid && !atomic_error;
      pending_q.pdst       <= atomic_pdst;
      pending_q.pdst_valid <= atomic_pdst_valid;
      pending_q.pdst_fp    <= 1'b0;
    end else begin
      pending_q.pass       <= replay.pass;
      pending_q.woken      <= replay.woken;
      pending_q.pdst       <= replay.pdst;
      pending_q.pdst_valid <= replay.pdst_valid;
      pending_q.pdst_fp    <= replay.pdst_fp;
    end
    pending_q.access <= '0;
    pending_q.lanes  <= '0;
  end

  // the rest of a replayed entry arrives from the load queue's payload array
  always_comb begin
    pending    = pending_q;
    pending.sq = replay_payload.sq;
    if (pending_q.pass != PASS_ATOMIC) begin
      pending.vaddr         = replay_payload.vaddr;
      pending.rob           = replay_payload.rob;
      pending.size          = replay_payload.size;
      pending.unsigned_load = replay_payload.unsigned_load;
      pending.lr            = replay_payload.lr;
      pending.pc_hash       = replay_payload.pc_hash;
    end
  end

  // AG
  stage_t ag;
  xlen_t  pending_upper;

  assign pending_upper = next_page(
      {{(XLEN - VADDR_W) {pending.vaddr[VADDR_W-1]}}, pending.vaddr[VADDR_W-1:PAGE_OFFSET_W]}
  );

  xlen_t base;
  xlen_t ag_offset;
  xlen_t sum;

  // an lr carries aq and rl in imm, so its offset is zero
  assign base = exec_ld.src1_bypass ? bypass_data : exec_ld.src1;
  assign ag_offset = (exec_ld.uop.f.fu == FU_AMO) ? '0 :
      {{(XLEN - 32) {exec_ld.uop.f.imm[31]}}, exec_ld.uop.f.imm};
  assign sum = base + ag_offset;


  always_comb begin
    ag = pending;
    if (exec_ld.valid) begin
      ag.valid         = 1'b1;
      ag.pass          = PASS_NORMAL;
      ag.woken         = exec_ld.uop.pdst_valid;
      ag.held          = 1'b0;
      ag.first         = 1'b1;
      ag.lq            = exec_ld.uop.lq;
      ag.sq            = exec_ld.uop.sq;
      ag.rob           = exec_ld.uop.rob;
      ag.pdst          = exec_ld.uop.pdst;
      ag.pdst_valid    = exec_ld.uop.pdst_valid;
      ag.pdst_fp       = exec_ld.uop.pdst_fp;
      ag.size          = exec_ld.uop.f.mem_size;
      ag.unsigned_load = exec_ld.uop.f.mem_unsigned;
      ag.lr            = (exec_ld.uop.f.fu == FU_AMO);
      ag.pc_hash       = exec_ld.uop.pc.addr[9:2];
      ag.vaddr         = sum[VADDR_W-1:0];
      ag.tval          = sum;
      // the range of the full sum is checked in DC1, off the adder's path
      ag.bad           = ag.lr && misaligned(sum[2:0], exec_ld.uop.f.mem_size);
      ag.cause         = EXC_LOAD_MISALIGNED;
    end
    // the second doubleword of a split comes from a replay, never from the adder
    if (exec_ld.valid) begin
      ag.access = sum[VADDR_W-1:0];
      ag.lanes  = access_lanes(sum[2:0], exec_ld.uop.f.mem_size, 1'b0);
    end else begin
      if (pending.pass == PASS_SPLIT_HI) begin
        ag.access = {pending.vaddr[VADDR_W-1:3] + VDW_W'(1), 3'b000};
      end else begin
        ag.access = pending.vaddr;
      end
      ag.lanes = access_lanes(pending.vaddr[2:0], pending.size, pending.pass == PASS_SPLIT_HI);
      // the upper page of a load across a page is range-checked in full width
      if ((pending.pass == PASS_SPLIT_HI) && crosses_page(
              pending.vaddr[PAGE_OFFSET_W-1:0], pending.size
          )) begin
        ag.tval  = pending_upper;
        ag.bad   = out_of_range(pending_upper[XLEN-1:SV39_TOP], ls_priv, satp_mode);
        ag.cause = translating(ls_priv, satp_mode) ? EXC_LOAD_PAGE : EXC_LOAD_ACCESS;
      end
    end
  end

  logic ag_live;

  assign ag_live    = ag.valid && !dies(ag.pass, ag.lq, kill_valid, kill_lq, flush);
  assign dc_valid   = ag_live && translated(ag.pass);
  assign dc_index   = ag.access[PAGE_OFFSET_W-1:0];
  assign dc_id      = ag.lq.idx;
  assign dc_pc_hash = ag.pc_hash;

  // first pass fills its entry
  always_comb begin
    fill.valid         = exec_ld.valid && ag_live;
    fill.lq            = ag.lq.idx;
    fill.vaddr         = ag.vaddr;
    fill.size          = ag.size;
    fill.unsigned_load = ag.unsigned_load;
    fill.lr            = ag.lr;
    fill.pdst          = ag.pdst;
    fill.pdst_valid    = ag.pdst_valid;
    fill.pdst_fp       = ag.pdst_fp;
    fill.rob           = ag.rob;
    fill.sq            = ag.sq;
    fill.pc_hash       = ag.pc_hash;
  end

  // DC1
  stage_t dc1;
  logic dc1_live;
  verdict_t verdict;
  paddr_t paddr;
  logic head_ok;
  logic set_wait;
  logic dc1_named;
  // an io access that is misaligned, split or an lr faults, decided a stage early
  logic dc1_io_refused;
  sq_id_t dc1_named_sq;
  sq_id_t dc2_named_sq;
  logic dc2_named_seen;

  assign named_query = ag.lq.idx;

  always_ff @(posedge clk) begin
    if (!rst_n) dc1.valid <= 1'b0;
    else dc1.valid <= ag_live;
    dc1[$bits(stage_t)-2:0] <= ag[$bits(stage_t)-2:0];
    dc1_named               <= named_valid && (ag.pass == PASS_NORMAL);
    dc1_io_refused          <= misaligned(ag.vaddr[2:0], ag.size) || ag.lr ||
        (ag.pass != PASS_NORMAL);
    dc1_named_sq            <= named_sq;
  end

  logic dc1_bad;

  assign dc1_bad = dc1.bad || (dc1.first && out_of_range(
      dc1.tval[XLEN-1:SV39_TOP], ls_priv, satp_mode
  ));
  assign dc1_live = dc1.valid && !dies(dc1.pass, dc1.lq, kill_valid, kill_lq, flush);
  assign tlb_valid = dc1.valid && translated(dc1.pass) && !dc1_bad;
  assign tlb_vpn = dc1.access[VADDR_W-1:PAGE_OFFSET_W];
  assign tlb_oldest = head_valid && (head == dc1.rob);
  assign paddr = {tlb_ppn, dc1.access[PAGE_OFFSET_W-1:0]};
  assign head_ok = head_valid && (head == dc1.rob) && (sq_head == dc1.sq) && head_idle;
  // only the store that the predictor names holds the load back
  assign set_wait = dc1_named && sq_before(
      dc1_named_sq, dc1.sq
  ) && !sq_before(
      dc1_named_sq, sq_head
  ) && !addr_known[dc1_named_sq.idx];

  always_comb begin
    verdict = '{fault: 1'b0, sleep: 1'b0, reason: WAIT_STA, head_op: 1'b0, started: 1'b0};
    if (translated(dc1.pass)) begin
      if (dc1_bad) begin
        verdict.fault = 1'b1;
      end else if (!tlb_hit) begin
        verdict.sleep  = 1'b1;
        verdict.reason = WAIT_TLB;
      end else if (tlb_page_fault || tlb_access_fault) begin
        verdict.fault = 1'b1;
      end else if (tlb_io && dc1_io_refused) begin
        verdict.fault = 1'b1;
      end else if (tlb_io || dc1.lr) begin
        verdict.head_op = 1'b1;
        verdict.sleep   = 1'b1;
        if (head_ok) begin
          verdict.reason  = WAIT_HEAD_DATA;
          verdict.started = 1'b1;
        end else begin
          verdict.reason = WAIT_HEAD;
        end
      end else if (set_wait) begin
        verdict.sleep  = 1'b1;
        verdict.reason = WAIT_STA;
      end
    end
  end

  // a fault names the lowest address of the part that failed
  xlen_t dc1_tval;
  exc_cause_e dc1_cause;

  always_comb begin
    dc1_tval  = dc1.tval;
    dc1_cause = dc1.cause;
    if (translated(dc1.pass) && dc1_bad && !dc1.bad) begin
      dc1_cause = translating(ls_priv, satp_mode) ? EXC_LOAD_PAGE : EXC_LOAD_ACCESS;
    end else if (translated(dc1.pass) && !dc1_bad) begin
      dc1_cause = tlb_page_fault ? EXC_LOAD_PAGE : EXC_LOAD_ACCESS;
      if ((dc1.pass == PASS_SPLIT_HI) && (dc1.access[PAGE_OFFSET_W-1:3] == '0)) begin
        dc1_tval = dc1.tval;
      end else begin
        dc1_tval = vaddr_sext('{invalid: 1'b0, addr: dc1.vaddr});
      end
    end
  end

  assign tlb_fault_taken = dc1_live && translated(
      dc1.pass
  ) && !dc1_bad && tlb_hit && (tlb_page_fault || tlb_access_fault);
  assign dc_ptag = paddr[PADDR_W-1:PAGE_OFFSET_W];
  assign dc_kill = dc1.valid && translated(
      dc1.pass
  ) && (!dc1_live || verdict.fault || verdict.sleep);


  assign search_dw = paddr[PADDR_W-1:3];
  assign search_lanes = dc1.lanes;
  assign search_sq = dc1.sq;

  always_comb begin
    head_start.valid = dc1_live && verdict.started;
    head_start.lq    = dc1.lq.idx;
    head_start.paddr = paddr;
    head_start.size  = dc1.size;
    head_start.lr    = dc1.lr;
  end

  // DC2
  stage_t dc2;
  logic dc2_fault;
  logic dc2_sleep;
  load_wait_e dc2_reason;
  logic dc2_head_op;
  logic dc2_live;

  always_ff @(posedge clk) begin
    if (!rst_n) dc2.valid <= 1'b0;
    else dc2.valid <= dc1_live;
    dc2[$bits(stage_t)-2:0] <= dc1[$bits(stage_t)-2:0];
    dc2.tval                <= dc1_tval;
    dc2.cause               <= dc1_cause;
    dc2_fault               <= verdict.fault;
    dc2_sleep               <= verdict.sleep;
    dc2_reason              <= verdict.reason;
    dc2_head_op             <= verdict.head_op;
    forward_match           <= search_match;
    // the forwarding pick's age mask is formed here, off the DC2 path
    for (int e = 0; e < SQ_DEPTH; e++) forward_below[e] <= (e < int'(dc1.sq.idx));
    dc2_named_sq            <= dc1_named_sq;
    dc2_named_seen          <= sta_known && (sta_known_sq == dc1_named_sq.idx);
  end

  assign dc2_live = dc2.valid && !dies(dc2.pass, dc2.lq, kill_valid, kill_lq, flush);

  logic need_cache;
  logic go;
  lq_update_t stop;

  assign need_cache = |(dc2.lanes & ~forward_lanes);

  always_comb begin
    stop = '0;
    stop.lq = dc2.lq.idx;
    stop.state = LQ_SLEEP;
    stop.reason = dc2_reason;
    stop.head_op = dc2_head_op;
    // the other half stays in its buffer, and so does a mark on its bytes
    stop.phase = dc2.held;
    stop.upper = (dc2.pass == PASS_SPLIT_HI) ^ dc2.held;
    stop.clear_mark = !dc2.held;
    stop.wait_tag = forward_std_sq;

    go = 1'b0;
    if (dc2_fault) begin
      go = 1'b1;
    end else if (dc2_sleep) begin
      stop.valid = 1'b1;
      if (dc2_reason == WAIT_STA) begin
        stop.wait_tag = dc2_named_sq;
        // the address that the load waits for was written while it was deciding
        if (dc2_named_seen || (sta_known && (sta_known_sq == dc2_named_sq.idx))) begin
          stop.state = LQ_READY;
        end
      end
    end else if (!translated(dc2.pass)) begin
      go = 1'b1;
    end else if (forward_atomic) begin
      stop.valid = 1'b1;
      stop.reason = WAIT_ATOMIC;
      stop.wait_tag = forward_atomic_sq;
    end else if (forward_std) begin
      stop.valid  = 1'b1;
      stop.reason = WAIT_STD;
    end else if (need_cache && dc_miss && first_half(
            dc2.pass, dc2.held, dc2.vaddr[2:0], dc2.size
        ) && (dc2.pass == PASS_NORMAL)) begin
      // the upper half runs while the lower line is filled, so the two misses overlap
      stop.valid = 1'b1;
      stop.state = LQ_READY;
      stop.upper = 1'b1;
    end else if (need_cache && dc_miss) begin
      stop.valid = 1'b1;
      stop.reason = WAIT_FILL;
      stop.wait_tag = (SQ_IDX_W + 1)'(dc_mshr);
      stop.refilled = refill_valid && (refill_mshr == dc_mshr);
    end else if (need_cache && (dc_nack || !dc_hit)) begin
      stop.valid = 1'b1;
      stop.state = LQ_READY;
    end else begin
      go = 1'b1;
    end
    stop.valid = stop.valid && dc2_live;
  end

  assign update[0] = stop;
  assign set_wait_event = stop.valid && dc2_sleep && (dc2_reason == WAIT_STA);
  assign data_wait_event = stop.valid && (stop.reason == WAIT_STD);
  // the first half of a split load writes no register
  assign load_cancel = dc2.valid && dc2.woken && (!go || dc2_fault || first_half(
      dc2.pass, dc2.held, dc2.vaddr[2:0], dc2.size
  ));
  assign load_cancel_pdst = dc2.pdst;
  assign load_cancel_fp = dc2.pdst_fp;

  // DC3 keeps the whole stage record although the result needs only part of it
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t dc3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dc3_fault;
  logic [7:0] dc3_forward_lanes;
  xlen_t dc3_forward_data;
  logic dc3_live;
  logic dc3_first;
  xlen_t split_buffer;
  xlen_t merged;
  xlen_t value;
  xlen_t result;

  always_ff @(posedge clk) begin
    if (!rst_n) dc3.valid <= 1'b0;
    else dc3.valid <= dc2_live && go;
    dc3[$bits(stage_t)-2:0] <= dc2[$bits(stage_t)-2:0];
    dc3_fault               <= dc2_fault;
    dc3_forward_lanes       <= forward_lanes;
    dc3_forward_data        <= forward_data;
  end

  assign dc3_live  = dc3.valid && !dies(dc3.pass, dc3.lq, kill_valid, kill_lq, flush);
  assign dc3_first = first_half(dc3.pass, dc3.held, dc3.vaddr[2:0], dc3.size) && !dc3_fault;

  always_comb begin
    logic [2*XLEN-1:0] pair;
    logic [2:0] offset;
    for (int b = 0; b < 8; b++) begin
      merged[b*8+:8] = dc3_forward_lanes[b] ? dc3_forward_data[b*8+:8] : dc_data[b*8+:8];
    end
    offset = dc3.vaddr[2:0];
    if (!dc3.held) pair = {merged, merged};
    else if (dc3.pass == PASS_SPLIT_HI) pair = {merged, split_buffer};
    else pair = {split_buffer, merged};
    value = 64'(pair >> {offset, 3'b000});
    if (dc3.pass == PASS_HEAD_DATA || dc3.pass == PASS_ATOMIC) value = head_data;
    result = extend_load(value, dc3.size, dc3.unsigned_load, dc3.pdst_fp);
  end

  logic completes;
  logic fails;

  assign fails = dc3_fault || (dc3.pass == PASS_FAULT) || (dc3.pass == PASS_ATOMIC && dc3.bad);
  assign completes = dc3_live && !dc3_first;

  // split buffers
  logic [SPLIT_BUFFERS-1:0] buffer_valid;
  lq_id_t [SPLIT_BUFFERS-1:0] buffer_owner;
  xlen_t [SPLIT_BUFFERS-1:0] buffer_data;
  logic [SPLIT_BUFFERS-1:0] buffer_pick;
  logic buffer_take;
  logic dc3_releases;
  logic [SPLIT_BUFFERS-1:0] buffer_release;
  logic [$clog2(SPLIT_BUFFERS+1)-1:0] buffer_free_count;

  always_comb begin
    buffer_free_count = '0;
    buffer_pick = '0;
    for (int b = SPLIT_BUFFERS - 1; b >= 0; b--) begin
      if (!buffer_valid[b]) begin
        buffer_free_count = buffer_free_count + 1'b1;
        buffer_pick = '0;
        buffer_pick[b] = 1'b1;
      end
    end
  end

  // an atomic pass carries no load-queue entry of its own
  assign dc3_releases = completes && (dc3.pass != PASS_ATOMIC);
  assign split_room = (buffer_free_count >= 2);
  assign split_free = (buffer_free_count != 0);
  assign buffer_take = dc3_live && dc3_first &&
      (split_room || (split_free && split_allowed[dc3.lq.idx]));

  always_comb begin
    for (int b = 0; b < SPLIT_BUFFERS; b++) begin
      buffer_release[b] = (kill_valid && !lq_before(buffer_owner[b], kill_lq)) ||
          (dc3_releases && (buffer_owner[b].idx == dc3.lq.idx));
    end
  end

  always_comb begin
    split_buffer = '0;
    for (int b = 0; b < SPLIT_BUFFERS; b++) begin
      if (buffer_valid[b] && (buffer_owner[b].idx == dc3.lq.idx)) split_buffer = buffer_data[b];
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < SPLIT_BUFFERS; b++) begin
      if (!rst_n || flush) begin
        buffer_valid[b] <= 1'b0;
      end else if (buffer_valid[b]) begin
        if (buffer_release[b]) buffer_valid[b] <= 1'b0;
      end else if (buffer_take && buffer_pick[b]) begin
        buffer_valid[b] <= 1'b1;
      end
      if (buffer_take && buffer_pick[b]) begin
        buffer_owner[b] <= dc3.lq;
        buffer_data[b]  <= merged;
      end
    end
  end

  assign wb_int = completes && !fails && dc3.pdst_valid && !dc3.pdst_fp;
  assign wb_fp = completes && !fails && dc3.pdst_valid && dc3.pdst_fp;
  assign wb_pdst = dc3.pdst;
  assign wb_data = result;

  assign completing_lq = dc3.lq.idx;
  assign done_valid = completes;
  assign done_rob = dc3.rob;
  assign done_part = (dc3.pass == PASS_ATOMIC) ? UOP_STA : UOP_MAIN;
  assign done_exc = '{
          valid: fails,
          cause: (dc3.pass == PASS_FAULT) ? EXC_LOAD_ACCESS : dc3.cause
      };
  assign done_tval = (dc3.pass == PASS_FAULT) ? vaddr_sext(
      '{invalid: 1'b0, addr: dc3.vaddr}
  ) : dc3.tval;
  assign done_replay = translated(dc3.pass) && !fails && completing_marked;

  assign head_consumed = dc3_live && ((dc3.pass == PASS_HEAD_DATA) || (dc3.pass == PASS_ATOMIC));
  assign atomic_done = dc3_live && (dc3.pass == PASS_ATOMIC);

  always_comb begin
    update[1]            = '0;
    update[1].valid      = dc3_live && (dc3.pass != PASS_ATOMIC);
    update[1].lq         = dc3.lq.idx;
    update[1].state      = dc3_first ? LQ_READY : LQ_DONE;
    update[1].phase      = buffer_take;
    update[1].upper      = (dc3.pass == PASS_SPLIT_HI);
    update[1].reason     = WAIT_STA;
    // a half that found no buffer is read again, so an earlier mark no longer holds
    update[1].clear_mark = dc3_first && !buffer_take;
  end

  // stages the store address search looks at
  assign pipe_valid = {
    dc3.valid && (dc3.pass == PASS_NORMAL),
    dc2.valid && (dc2.pass == PASS_NORMAL),
    dc1.valid && (dc1.pass == PASS_NORMAL)
  };
  assign pipe_hi = {
    dc3.valid && (dc3.pass == PASS_SPLIT_HI),
    dc2.valid && (dc2.pass == PASS_SPLIT_HI),
    dc1.valid && (dc1.pass == PASS_SPLIT_HI)
  };
  assign pipe_lq = {dc3.lq.idx, dc2.lq.idx, dc1.lq.idx};

endmodule
