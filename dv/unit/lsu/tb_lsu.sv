module tb_lsu;
  import dgf_pkg::*;

  // memory regions of the test; the main one straddles a page boundary
  localparam logic [PADDR_W-1:0] MainBase = 40'h00_8000_0f80;
  localparam int MainBytes = 256;
  localparam logic [PADDR_W-1:0] IoBase = 40'h00_1000_1000;
  localparam int IoBytes = 32;
  localparam int MaxOps = 4096;
  localparam int Lines = MainBytes / LINE_BYTES;

  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_AMO,
    OP_LR,
    OP_SC
  } op_kind_e;

  logic clk;
  logic rst_n;

  dgf_lsq_alloc_if lsq_alloc ();
  dgf_exec_if exec_ld ();
  dgf_exec_if exec_sta ();
  dgf_exec_if exec_std ();
  dgf_wb_if wb_ld ();
  dgf_wb_if wb_ld_fp ();
  dgf_wb_if wb_alu0 ();
  dgf_wb_if wb_alu1 ();
  dgf_wb_if wb_alubr ();
  dgf_wb_if wb_shared ();
  dgf_wb_if wb_fp0 ();
  dgf_wb_if wb_fp1 ();
  dgf_complete_if done_ld ();
  dgf_complete_if done_st ();
  dgf_wakeup_if wakeup ();
  dgf_dcache_if dcache ();
  dgf_tlb_if dtlb ();
  dgf_commit_if commit ();
  dgf_branch_if branch ();
  dgf_flush_if flush ();
  dgf_fence_if fence ();
  dgf_csr_if csr ();
  dgf_trace_if trace ();
  dgf_event_if events ();

  dgf_lsu dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .lsq_alloc(lsq_alloc.lsu),
      .exec_ld  (exec_ld.pipe),
      .exec_sta (exec_sta.pipe),
      .exec_std (exec_std.pipe),
      .wb_ld    (wb_ld.source),
      .wb_ld_fp (wb_ld_fp.source),
      .wb_alu0  (wb_alu0.sink),
      .wb_alu1  (wb_alu1.sink),
      .wb_alubr (wb_alubr.sink),
      .wb_shared(wb_shared.sink),
      .wb_fp0   (wb_fp0.sink),
      .wb_fp1   (wb_fp1.sink),
      .done_ld  (done_ld.source),
      .done_st  (done_st.source),
      .wakeup   (wakeup.lsu),
      .dcache   (dcache.lsu),
      .dtlb     (dtlb.tlb),
      .commit   (commit.sink),
      .branch   (branch.sink),
      .flush    (flush.sink),
      .fence    (fence.lsu),
      .csr      (csr.sink),
      .trace    (trace.lsu),
      .events   (events.lsu)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // program
  op_kind_e          op_kind                [   MaxOps];
  logic       [63:0] op_addr                [   MaxOps];
  int                op_size                [   MaxOps];
  bit                op_unsigned            [   MaxOps];
  bit                op_fp                  [   MaxOps];
  logic       [63:0] op_data                [   MaxOps];
  amo_op_e           op_amo                 [   MaxOps];
  int                op_ld_delay            [   MaxOps];
  int                op_sta_delay           [   MaxOps];
  int                op_std_delay           [   MaxOps];
  bit                op_expect_fault        [   MaxOps];
  bit                op_fault_page          [   MaxOps];
  logic       [47:0] op_pc                  [   MaxOps];
  int                op_forwarders          [   MaxOps];
  int                op_split_forwarders    [   MaxOps];

  bit                op_dispatched          [   MaxOps];
  int                op_cycle               [   MaxOps];
  rob_id_t           op_rob                 [   MaxOps];
  lq_id_t            op_lq                  [   MaxOps];
  sq_id_t            op_sq                  [   MaxOps];
  bit                op_issued_ld           [   MaxOps];
  bit                op_issued_sta          [   MaxOps];
  bit                op_issued_std          [   MaxOps];
  bit                op_done_main           [   MaxOps];
  bit                op_done_sta            [   MaxOps];
  bit                op_done_std            [   MaxOps];
  bit                op_exc                 [   MaxOps];
  exc_cause_e        op_cause               [   MaxOps];
  logic       [63:0] op_tval                [   MaxOps];
  bit                op_replay              [   MaxOps];
  bit                op_has_result          [   MaxOps];
  logic       [63:0] op_result              [   MaxOps];
  int                op_ld_issue_cycle      [   MaxOps];
  int                op_sta_cycle           [   MaxOps];

  bit                reservation_ref_valid;
  logic       [63:0] reservation_ref_line;
  int                kill_cut;
  int                program_len;
  int                head_op;
  int                disp;
  rob_id_t           next_rob;
  int                cycle;
  bit                active;
  int                errors;
  int                last_commit_cycle;

  // knobs
  int                nack_pct;
  int                store_ready_pct;
  int                store_latency_min;
  int                store_latency_max;
  int                fill_latency_min;
  int                fill_latency_max;
  int                evict_pct;
  int                evict_after_fill;
  int                kill_pct;
  int                flush_pct;
  int                head_ready_pct;
  int                fill_error_pct;

  // counters for the report
  int                n_commits;
  int                n_loads_checked;
  int                n_stores_checked;
  int                n_replays_seen;
  int                n_kills;
  int                n_flushes;
  int                n_faults;
  int                n_bypassed;
  int                n_violation_events;
  int                n_set_wait_events;
  int                n_data_wait_events;
  int                n_order_flushes;
  int                n_two_store_forwards;
  int                n_split_loads_checked;
  int                n_split_stores_checked;
  int                n_forwards_into_split;
  int                n_forwards_from_split;
  int                n_split_done;
  int                n_split_before_head;
  int                n_split_loads_early;
  int                n_split_stores_early;
  int                n_split_store_marks;
  int                n_split_faults_lower;
  int                n_split_faults_upper;
  int                n_dtlb_miss_events;
  int                n_nacks;
  int                only;

  // reference memory in program order, and the memory behind the cache model
  logic       [ 7:0] ref_main               [MainBytes];
  logic       [ 7:0] ref_io                 [  IoBytes];
  logic       [ 7:0] mem_main               [MainBytes];
  logic       [ 7:0] mem_io                 [  IoBytes];

  function automatic bit in_main(logic [63:0] a);
    return a >= 64'(MainBase) && a < 64'(MainBase) + 64'(MainBytes);
  endfunction

  function automatic bit in_io(logic [63:0] a);
    return a >= 64'(IoBase) && a < 64'(IoBase) + 64'(IoBytes);
  endfunction

  function automatic logic [7:0] ref_byte(logic [63:0] a);
    if (in_main(a)) return ref_main[int'(a-64'(MainBase))];
    if (in_io(a)) return ref_io[int'(a-64'(IoBase))];
    return 8'h00;
  endfunction

  function automatic void ref_write(logic [63:0] a, int bytes, logic [63:0] value);
    for (int b = 0; b < bytes; b++) begin
      if (in_main(a + 64'(b))) ref_main[int'(a+64'(b)-64'(MainBase))] = value[b*8+:8];
      else if (in_io(a + 64'(b))) ref_io[int'(a+64'(b)-64'(IoBase))] = value[b*8+:8];
    end
  endfunction

  function automatic logic [63:0] ref_read(logic [63:0] a, int bytes);
    logic [63:0] v;
    v = '0;
    for (int b = 0; b < bytes; b++) v[b*8+:8] = ref_byte(a + 64'(b));
    return v;
  endfunction

  function automatic logic [63:0] extend(logic [63:0] raw, int bytes, bit uns, bit fp);
    logic [63:0] v;
    v = (bytes == 8) ? raw : (raw & ((64'd1 << (bytes * 8)) - 1));
    if (fp && bytes == 4) return {32'hffff_ffff, v[31:0]};
    if (!uns && bytes < 8 && v[bytes*8-1]) v = v | ~((64'd1 << (bytes * 8)) - 1);
    return v;
  endfunction

  // independent amo arithmetic for expected values
  function automatic logic [63:0] amo_new(amo_op_e op, int bytes, logic [63:0] old_raw,
                                          logic [63:0] src);
    logic signed [63:0] a;
    logic signed [63:0] b;
    logic [63:0] ua;
    logic [63:0] ub;
    logic [63:0] r;
    a  = extend(old_raw, bytes, 1'b0, 1'b0);
    b  = extend(src, bytes, 1'b0, 1'b0);
    ua = extend(old_raw, bytes, 1'b1, 1'b0);
    ub = extend(src, bytes, 1'b1, 1'b0);
    case (op)
      AMO_SWAP: r = src;
      AMO_ADD:  r = a + b;
      AMO_XOR:  r = a ^ b;
      AMO_AND:  r = a & b;
      AMO_OR:   r = a | b;
      AMO_MIN:  r = (a < b) ? a : b;
      AMO_MAX:  r = (a > b) ? a : b;
      AMO_MINU: r = (ua < ub) ? ua : ub;
      AMO_MAXU: r = (ua > ub) ? ua : ub;
      default:  r = src;
    endcase
    return (bytes == 8) ? r : (r & 64'hffff_ffff);
  endfunction

  // faults: bare accesses beyond 2^40 take access faults, translated ones page faults
  function automatic exc_cause_e expected_cause(int i);
    bit store;
    store = is_store_kind(op_kind[i]);
    if (op_fault_page[i]) return store ? EXC_STORE_PAGE : EXC_LOAD_PAGE;
    return store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
  endfunction

  logic [VPN_W-1:0] fault_vpn;

  // a split access names the first byte of the faulting page when only its upper part faults
  function automatic logic [63:0] fault_tval(int i);
    logic [63:0] last;
    last = op_addr[i] + 64'(op_size[i] - 1);
    if (op_fault_page[i] && last[63:12] != op_addr[i][63:12] &&
        op_addr[i][63:12] != 52'(fault_vpn)) begin
      return {last[63:12], 12'h000};
    end
    return op_addr[i];
  endfunction

  function automatic bit crosses_dword(int i);
    return (op_addr[i] >> 3) != ((op_addr[i] + 64'(op_size[i] - 1)) >> 3);
  endfunction

  function automatic bit is_store_kind(op_kind_e k);
    return k == OP_STORE || k == OP_AMO || k == OP_SC;
  endfunction

  function automatic bit is_load_kind(op_kind_e k);
    return k == OP_LOAD || k == OP_LR;
  endfunction

  function automatic int find_rob(rob_id_t r);
    for (int i = head_op; i < disp; i++) begin
      if (op_dispatched[i] && op_rob[i] == r) return i;
    end
    return -1;
  endfunction

  function automatic int find_pdst(preg_t p);
    for (int i = head_op; i < disp; i++) begin
      if (op_dispatched[i] && preg_t'(op_rob[i].idx) == p) return i;
    end
    return -1;
  endfunction

  function automatic rob_id_t rob_next(rob_id_t r);
    rob_id_t n;
    if (r.idx == ROB_IDX_W'(ROB_DEPTH - 1)) begin
      n.idx  = '0;
      n.wrap = !r.wrap;
    end else begin
      n.idx  = r.idx + 1'b1;
      n.wrap = r.wrap;
    end
    return n;
  endfunction

  task automatic error(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // forget every op from index on, so it dispatches again
  function automatic void undispatch(int from);
    for (int i = from; i < disp; i++) begin
      op_dispatched[i] = 1'b0;
      op_issued_ld[i]  = 1'b0;
      op_issued_sta[i] = 1'b0;
      op_issued_std[i] = 1'b0;
      op_done_main[i]  = 1'b0;
      op_done_sta[i]   = 1'b0;
      op_done_std[i]   = 1'b0;
      op_exc[i]        = 1'b0;
      op_replay[i]     = 1'b0;
      op_has_result[i] = 1'b0;
    end
    if (from < disp) next_rob = op_rob[from];
    disp = from;
  endfunction

  // cache model
  bit present[Lines];
  bit filling[Lines];
  int fill_timer[Lines];
  bit fill_bad[Lines];
  int evict_timer[Lines];
  bit evicted_once[Lines];

  // load pipe requests: AG sampled, then DC1, DC2 and DC3
  bit ag_v;
  logic [11:0] ag_index;
  bit dc2_v;
  logic [PADDR_W-1:0] dc2_paddr;
  bit resp_hit;
  bit resp_miss;
  bit resp_nack;
  logic [DC_MSHR_W-1:0] resp_mshr;
  bit dc3_v;
  logic [63:0] resp_data;

  // store drain
  typedef struct {
    logic [PADDR_W-1:3] paddr;
    logic [63:0] data;
    logic [7:0] mask;
    bit uncached;
    logic [SQ_IDX_W-1:0] id;
    int timer;
  } store_t;

  store_t stores_pending[$];
  bit store_ready_q;
  bit done_now;
  logic [SQ_IDX_W-1:0] done_id_now;
  store_t done_store;

  // head port
  bit head_ready_q;
  bit head_busy;
  int head_timer;
  logic [63:0] head_resp;
  bit head_resp_err;
  bit head_resp_fail;
  bit reservation;
  logic [PADDR_W-1:0] reservation_line;

  // mmu model; in translated runs pages map to themselves, start clean, and one page faults
  localparam logic [VPN_W-1:0] FaultVpn = VPN_W'(40'h00_8000_1000 >> 12);
  bit translated;
  bit tlb_dirty_q;
  bit tlb_id_q;
  bit dirty_pages[logic [VPN_W-1:0]];
  int n_dirty_requests;
  int n_reread_requests;
  bit tlb_flush_request;
  // the op at the head when a D bit was last asked for, which must then not fault
  int dirty_request_op;

  function automatic bit page_dirty(logic [VPN_W-1:0] vpn);
    return dirty_pages.exists(vpn);
  endfunction

  function automatic void set_page_dirty(logic [VPN_W-1:0] vpn);
    dirty_pages[vpn] = 1'b1;
  endfunction

  bit tlb_ready_q;
  bit tlb_busy;
  int tlb_timer;
  logic [VPN_W-1:0] tlb_vpn_q;
  access_e tlb_access_q;

  function automatic int line_of(logic [PADDR_W-1:0] a);
    return int'((a - MainBase) >> LINE_OFFSET_W);
  endfunction

  function automatic bit main_pa(logic [PADDR_W-1:0] a);
    return a >= MainBase && a < MainBase + PADDR_W'(MainBytes);
  endfunction

  function automatic logic [63:0] mem_dword(logic [PADDR_W-1:0] dw_addr);
    logic [63:0] v;
    for (int b = 0; b < 8; b++) begin
      logic [PADDR_W-1:0] a;
      a = dw_addr + PADDR_W'(b);
      if (main_pa(a)) v[b*8+:8] = mem_main[int'(a-MainBase)];
      else if (a >= IoBase && a < IoBase + PADDR_W'(IoBytes)) v[b*8+:8] = mem_io[int'(a-IoBase)];
      else v[b*8+:8] = 8'hxx;
    end
    return v;
  endfunction

  function automatic void mem_write(logic [PADDR_W-1:0] a, int bytes, logic [63:0] value);
    for (int b = 0; b < bytes; b++) begin
      logic [PADDR_W-1:0] x;
      x = a + PADDR_W'(b);
      if (main_pa(x)) mem_main[int'(x-MainBase)] = value[b*8+:8];
      else if (x >= IoBase && x < IoBase + PADDR_W'(IoBytes))
        mem_io[int'(x-IoBase)] = value[b*8+:8];
    end
  endfunction

  function automatic logic [63:0] mem_read(logic [PADDR_W-1:0] a, int bytes);
    logic [63:0] v;
    v = '0;
    for (int b = 0; b < bytes; b++) begin
      logic [PADDR_W-1:0] x;
      x = a + PADDR_W'(b);
      if (main_pa(x)) v[b*8+:8] = mem_main[int'(x-MainBase)];
      else if (x >= IoBase && x < IoBase + PADDR_W'(IoBytes)) v[b*8+:8] = mem_io[int'(x-IoBase)];
    end
    return v;
  endfunction

  function automatic int rand_range(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom % 100) < pct;
  endfunction

  // sampling, at the rising edge
  bit announce_seen;
  bit commit_pending;
  int commit_slot_op[COMMIT_WIDTH];
  bit commit_slot_valid[COMMIT_WIDTH];
  bit store_committed;
  bit atomic_at_head;

  always @(posedge clk) begin
    if (!rst_n) begin
      ag_v = 0;
      dc2_v = 0;
      dc3_v = 0;
      announce_seen = 0;
      commit_pending = 0;
    end else begin
      cycle++;
      announce_seen = wakeup.replay_announce;
      if (wakeup.replay_announce) n_replays_seen++;
      if (events.order_violation) n_violation_events++;
      if (events.store_set_wait) n_set_wait_events++;
      if (events.store_data_wait) n_data_wait_events++;
      if (events.dtlb_miss) n_dtlb_miss_events++;

      // completions
      if (done_ld.valid)
        completion(done_ld.rob, done_ld.part, done_ld.exc, done_ld.tval, done_ld.replay);
      if (done_st.valid)
        completion(done_st.rob, done_st.part, done_st.exc, done_st.tval, done_st.replay);
      if (wb_ld.valid) capture(wb_ld.pdst, wb_ld.data, 1'b0);
      if (wb_ld_fp.valid) capture(wb_ld_fp.pdst, wb_ld_fp.data, 1'b1);

      // commits of this cycle against the reference, in slot order
      store_committed = 0;
      if (commit_pending) begin
        for (int k = 0; k < COMMIT_WIDTH; k++) begin
          if (commit_slot_valid[k]) begin
            check_commit(k, commit_slot_op[k]);
            if (is_store_kind(op_kind[commit_slot_op[k]])) store_committed = 1;
          end
        end
        commit_pending = 0;
      end

      // cache model: DC2 reads the array before this cycle's landed writes
      dc3_v = 0;
      if (dc2_v && resp_hit) begin
        dc3_v = 1;
        resp_data = mem_dword({dc2_paddr[PADDR_W-1:3], 3'b000});
      end
      dc2_v = 0;
      resp_hit = 0;
      resp_miss = 0;
      resp_nack = 0;
      if (ag_v && !dcache.load_kill) begin
        logic [PADDR_W-1:0] pa;
        pa = {dcache.load_ptag, ag_index};
        dc2_v = 1;
        dc2_paddr = pa;
        if (main_pa(pa)) begin
          int l;
          l = line_of(pa);
          if (chance(nack_pct)) begin
            resp_nack = 1;
            n_nacks++;
          end else if (present[l]) begin
            resp_hit = 1;
          end else begin
            resp_miss = 1;
            resp_mshr = DC_MSHR_W'(l);
            if (!filling[l]) begin
              filling[l] = 1;
              fill_timer[l] = rand_range(fill_latency_min, fill_latency_max);
              fill_bad[l] = chance(fill_error_pct);
            end
          end
        end else begin
          error($sformatf("load to %h outside main memory reached the cache", pa));
        end
      end
      ag_v = dcache.load_valid;
      ag_index = dcache.load_index;

      // drain writes land when store_done is seen
      if (done_now) mem_store(done_store);

      // drain requests
      if (dcache.store_valid && store_ready_q) begin
        store_t s;
        s.paddr = dcache.store_paddr;
        s.data = dcache.store_data;
        s.mask = dcache.store_mask;
        s.uncached = dcache.store_uncached;
        s.id = dcache.store_id;
        s.timer = rand_range(store_latency_min, store_latency_max);
        if (s.uncached != !main_pa({s.paddr, 3'b000})) begin
          error($sformatf("drain to %h marked uncached %0d", {s.paddr, 3'b000}, s.uncached));
        end
        stores_pending.push_back(s);
      end

      // head port
      if (dcache.head_valid && head_ready_q) head_accept();

      // at rest the memory behind the cache must match the committed stores. sq_empty
      // counts committed stores only, so a store committed at this edge is not in it yet,
      // and an atomic at the head may have written memory before it commits
      if (head_op < disp) atomic_at_head = op_kind[head_op] == OP_AMO || op_kind[head_op] == OP_SC;
      else atomic_at_head = 0;
      if (fence.sq_empty && stores_pending.size() == 0 && !head_busy && !done_now &&
          !dcache.store_valid && !store_committed && !atomic_at_head && active) begin
        for (int b = 0; b < MainBytes; b++) begin
          if (mem_main[b] !== ref_main[b]) begin
            error($sformatf(
                  "memory at %h holds %h at rest, expected %h",
                  MainBase + PADDR_W'(b),
                  mem_main[b],
                  ref_main[b]
                  ));
            for (int b2 = 0; b2 < MainBytes; b2++) ref_main[b2] = mem_main[b2];
            break;
          end
        end
      end

      // tlb requests
      if (dtlb.req_valid && tlb_ready_q && !tlb_busy && !dtlb.flush_all) begin
        tlb_busy = 1;
        tlb_timer = rand_range(1, 6);
        tlb_vpn_q = dtlb.req_vpn;
        tlb_access_q = dtlb.req_access;
        tlb_dirty_q = dtlb.req_dirty;
        tlb_id_q = dtlb.req_id;
        if (dtlb.req_dirty) begin
          n_dirty_requests++;
          dirty_request_op = head_op;
        end
        if (dtlb.req_reread) n_reread_requests++;
      end
    end
  end

  task automatic completion(rob_id_t r, uop_part_e part, exc_t exc, logic [63:0] tval,
                            logic replay);
    int i;
    i = find_rob(r);
    if (i < 0) return;
    if (replay) begin
      op_replay[i] = 1'b1;
      return;
    end
    if (part == UOP_STA) op_sta_cycle[i] = cycle;
    if (crosses_dword(i) && !exc.valid && part != UOP_STD) begin
      n_split_done++;
      if (i != head_op) begin
        n_split_before_head++;
        if (is_load_kind(op_kind[i])) n_split_loads_early++;
        else n_split_stores_early++;
      end else if (only == 8) begin
        $display("  op %0d completed at the head, cycle %0d", i, cycle);
      end
    end
    if (exc.valid) begin
      op_exc[i]   = 1'b1;
      op_cause[i] = exc.cause;
      op_tval[i]  = tval;
    end
    if (part == UOP_STD) op_done_std[i] = 1'b1;
    else if (part == UOP_STA) op_done_sta[i] = 1'b1;
    else op_done_main[i] = 1'b1;
    if (!is_store_kind(op_kind[i]) && part != UOP_MAIN) begin
      error($sformatf("op %0d, a load, completed part %0d", i, part));
    end
  endtask

  task automatic capture(preg_t p, logic [63:0] value, bit fp);
    int i;
    i = find_pdst(p);
    if (i < 0) return;
    if (fp != (op_fp[i] && op_kind[i] == OP_LOAD)) begin
      error($sformatf("op %0d written to the wrong register file", i));
    end
    op_has_result[i] = 1'b1;
    op_result[i] = value;
    op_forwarders[i] = forwarders(i);
    op_split_forwarders[i] = split_forwarders(i);
  endtask

  // Older stores not yet committed that give a load its bytes. Their bytes cannot
  // be in memory yet, so a load that returns them correctly took them forwarded.
  function automatic int forwarders(int i);
    int count;
    int source;
    int last;
    count = 0;
    last  = -1;
    if (op_kind[i] != OP_LOAD) return 0;
    for (int b = 0; b < op_size[i]; b++) begin
      source = -1;
      for (int j = head_op; j < i; j++) begin
        if (op_kind[j] == OP_STORE && !op_expect_fault[j] && op_addr[i] + 64'(b) >= op_addr[j] &&
            op_addr[i] + 64'(b) < op_addr[j] + 64'(op_size[j])) begin
          source = j;
        end
      end
      if (source >= 0 && source != last) begin
        count++;
        last = source;
      end
    end
    return count;
  endfunction

  // stores among those forwarders that cross a doubleword
  function automatic int split_forwarders(int i);
    bit counted[int];
    if (op_kind[i] != OP_LOAD) return 0;
    for (int b = 0; b < op_size[i]; b++) begin
      int source;
      source = -1;
      for (int j = head_op; j < i; j++) begin
        if (op_kind[j] == OP_STORE && !op_expect_fault[j] && op_addr[i] + 64'(b) >= op_addr[j] &&
            op_addr[i] + 64'(b) < op_addr[j] + 64'(op_size[j])) begin
          source = j;
        end
      end
      if (source >= 0 && crosses_dword(source)) counted[source] = 1'b1;
    end
    return counted.num();
  endfunction

  function automatic bit complete(int i);
    if (op_exc[i] || op_replay[i])
      return op_done_main[i] || op_done_sta[i] || op_done_std[i] || op_replay[i];
    if (op_kind[i] == OP_LOAD || op_kind[i] == OP_LR) return op_done_main[i];
    return op_done_sta[i] && op_done_std[i];
  endfunction

  // The ports do not name the store that marked a load. A split store to the load's bytes
  // whose address pass completed after the load issued is taken as the one.
  function automatic bit marked_by_split_store(int i);
    for (int j = (i > 64) ? i - 64 : 0; j < i; j++) begin
      if (op_kind[j] != OP_STORE || op_expect_fault[j] || !crosses_dword(j)) continue;
      if (op_sta_cycle[j] >= op_ld_issue_cycle[i] && overlaps(j, i)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit overlaps(int a, int b);
    return op_addr[a] < op_addr[b] + 64'(op_size[b]) && op_addr[a] + 64'(op_size[a]) > op_addr[b];
  endfunction

  task automatic check_commit(int slot, int i);
    int bytes;
    logic [63:0] expected;
    bytes = op_size[i];
    case (op_kind[i])
      OP_LOAD, OP_LR: begin
        expected = extend(ref_read(op_addr[i], bytes), bytes, op_unsigned[i], op_fp[i]);
        if (!op_has_result[i]) error($sformatf("load %0d committed without a result", i));
        else if (op_result[i] !== expected) begin
          error($sformatf(
                "load %0d at %h size %0d returned %h, expected %h",
                i,
                op_addr[i],
                bytes,
                op_result[i],
                expected
                ));
          for (int j = i - 12; j < i; j++) begin
            if (j >= 0 && is_store_kind(
                    op_kind[j]
                ) && op_addr[j] < op_addr[i] + 64'(bytes) &&
                    op_addr[j] + 64'(op_size[j]) > op_addr[i]) begin
              $display("  older op %0d kind %0d at %h size %0d data %h sq %0d", j, op_kind[j],
                       op_addr[j], op_size[j], op_data[j], op_sq[j]);
            end
          end
          $display("  load lq %0d sq %0d rob %0d", op_lq[i], op_sq[i], op_rob[i]);
        end
        n_loads_checked++;
        if (op_has_result[i] && op_result[i] === expected && op_forwarders[i] >= 2) begin
          n_two_store_forwards++;
        end
        if (op_has_result[i] && op_result[i] === expected) begin
          if (crosses_dword(i)) n_split_loads_checked++;
          if (crosses_dword(i) && op_forwarders[i] > 0) n_forwards_into_split++;
          if (op_split_forwarders[i] > 0) n_forwards_from_split++;
        end
        if (op_kind[i] == OP_LR) begin
          reservation_ref_valid = 1'b1;
          reservation_ref_line  = op_addr[i] & ~64'h3f;
        end
        if (trace.store_valid[slot]) error($sformatf("load %0d traced as a store", i));
      end
      default: begin
        logic [63:0] value;
        bit writes;
        writes = 1'b1;
        value  = op_data[i] & ((bytes == 8) ? '1 : ((64'd1 << (bytes * 8)) - 1));
        if (op_kind[i] == OP_AMO) begin
          logic [63:0] old;
          old = ref_read(op_addr[i], bytes);
          expected = extend(old, bytes, 1'b0, 1'b0);
          if (!op_has_result[i] || op_result[i] !== expected) begin
            error($sformatf("amo %0d returned %h, expected %h", i, op_result[i], expected));
          end
          value = amo_new(op_amo[i], bytes, old, op_data[i]);
        end else if (op_kind[i] == OP_SC) begin
          // the cache may fail an sc; it must never succeed without the reservation
          if (!op_has_result[i]) error($sformatf("sc %0d committed without a result", i));
          writes = op_has_result[i] && op_result[i] == 64'd0;
          if (writes && !(reservation_ref_valid &&
                          reservation_ref_line == (op_addr[i] & ~64'h3f))) begin
            error($sformatf("sc %0d succeeded without a reservation", i));
          end
          if (op_has_result[i] && op_result[i] > 64'd1) error("sc result not 0 or 1");
          reservation_ref_valid = 1'b0;
        end
        if (trace.store_valid[slot] !== writes) begin
          error($sformatf(
                "store %0d trace valid %0d, expected %0d", i, trace.store_valid[slot], writes));
        end else if (writes) begin
          if (64'(trace.store_paddr[slot]) !== op_addr[i] ||
              trace.store_size[slot] !== 4'(bytes) ||
              (trace.store_data[slot] & ((bytes == 8) ? '1 : ((64'd1 << (bytes * 8)) - 1))) !==
              value) begin
            error($sformatf(
                  "store %0d traced %h/%0d/%h, expected %h/%0d/%h",
                  i,
                  trace.store_paddr[slot],
                  trace.store_size[slot],
                  trace.store_data[slot],
                  op_addr[i],
                  bytes,
                  value
                  ));
          end
          ref_write(op_addr[i], bytes, value);
          if (crosses_dword(i)) n_split_stores_checked++;
        end
        n_stores_checked++;
      end
    endcase
  endtask

  task automatic mem_store(store_t s);
    for (int b = 0; b < 8; b++) begin
      if (s.mask[b]) mem_write({s.paddr, 3'b000} + PADDR_W'(b), 1, 64'(s.data[b*8+:8]));
    end
  endtask

  task automatic head_accept();
    logic [PADDR_W-1:0] a;
    int bytes;
    a = dcache.head_paddr;
    bytes = 1 << dcache.head_size;
    head_busy = 1;
    head_timer = rand_range(1, 8);
    head_resp_err = 0;
    head_resp_fail = 0;
    if (dcache.head_io_load) begin
      if (main_pa(a)) error("uncached load to main memory");
      head_resp = mem_read(a, bytes);
    end else begin
      logic [63:0] old;
      if (!main_pa(a)) error("atomic outside main memory");
      old = mem_read(a, bytes);
      head_resp = old;
      case (dcache.head_amo)
        AMO_LR: begin
          reservation = 1;
          reservation_line = a & ~PADDR_W'(63);
        end
        AMO_SC: begin
          head_resp_fail = !(reservation && reservation_line == (a & ~PADDR_W'(63))) || chance(20);
          if (!head_resp_fail) mem_write(a, bytes, dcache.head_data);
          reservation = 0;
        end
        default: mem_write(a, bytes, amo_new(dcache.head_amo, bytes, old, dcache.head_data));
      endcase
    end
  endtask

  // driving, at the falling edge
  logic [RENAME_WIDTH-1:0] ld_valid_d;
  logic [RENAME_WIDTH-1:0] st_valid_d;

  always @(negedge clk) begin
    int loads;
    int stores;
    bit kill_now;
    bit flush_now;
    bit stop_commit;

    // defaults
    branch.valid = 0;
    branch.mispredict = 0;
    flush.valid = 0;
    flush.replay = 0;
    flush.pc = '0;
    commit.valid = '0;
    commit.load = '0;
    commit.store = '0;
    lsq_alloc.ld_valid = '0;
    lsq_alloc.st_valid = '0;
    lsq_alloc.op = '0;
    exec_ld.valid = 0;
    exec_sta.valid = 0;
    exec_std.valid = 0;
    dcache.load_hit = resp_hit && dc2_v;
    dcache.load_miss = resp_miss && dc2_v;
    dcache.load_nack = resp_nack && dc2_v;
    dcache.load_mshr = resp_mshr;
    dcache.load_data = dc3_v ? resp_data : 64'hdead_beef_dead_beef;
    dcache.refill_valid = 0;
    dcache.refill_error = 0;
    dcache.store_done = 0;
    dcache.head_resp_valid = 0;
    dtlb.resp_valid = 0;
    dtlb.flush_all = 0;
    dtlb.flush_vpn_valid = 0;
    done_now = 0;

    if (rst_n) begin
      // refills and evictions
      begin
        bit refilled;
        refilled = 0;
        for (int l = 0; l < Lines; l++) begin
          if (filling[l] && !refilled) begin
            fill_timer[l]--;
            if (fill_timer[l] <= 0) begin
              refilled = 1;
              filling[l] = 0;
              dcache.refill_valid = 1;
              dcache.refill_mshr = DC_MSHR_W'(l);
              dcache.refill_error = fill_bad[l];
              present[l] = !fill_bad[l];
              if (!evicted_once[l]) evict_timer[l] = evict_after_fill;
              evicted_once[l] = evicted_once[l] || (evict_after_fill > 0);
            end
          end else if (present[l]) begin
            if (evict_timer[l] > 0) begin
              evict_timer[l]--;
              if (evict_timer[l] == 0) present[l] = 0;
            end else if (chance(evict_pct)) begin
              present[l] = 0;
            end
            if (!present[l] && reservation && line_of(reservation_line) == l) reservation = 0;
          end
        end
      end

      // drain completions, out of order
      if (stores_pending.size() > 0) begin
        int pick;
        pick = int'($urandom % stores_pending.size());
        // writes to one doubleword land in order; others may finish out of order
        for (int s = pick - 1; s >= 0; s--) begin
          if (stores_pending[s].paddr == stores_pending[pick].paddr) pick = s;
        end
        for (int s = 0; s < stores_pending.size(); s++) begin
          if (stores_pending[s].timer > 0) stores_pending[s].timer--;
        end
        if (stores_pending[pick].timer == 0) begin
          done_now = 1;
          done_store = stores_pending[pick];
          dcache.store_done = 1;
          dcache.store_done_id = stores_pending[pick].id;
          stores_pending.delete(pick);
        end
      end
      store_ready_q = chance(store_ready_pct);
      dcache.store_ready = store_ready_q;

      // head answers
      if (head_busy) begin
        head_timer--;
        if (head_timer <= 0) begin
          head_busy = 0;
          dcache.head_resp_valid = 1;
          dcache.head_resp_data = head_resp;
          dcache.head_resp_error = head_resp_err;
          dcache.head_resp_sc_fail = head_resp_fail;
        end
      end
      if (fence.clear_reservation) reservation = 0;
      head_ready_q = !head_busy && chance(head_ready_pct);
      dcache.head_ready = head_ready_q;

      // walks
      if (tlb_busy) begin
        tlb_timer--;
        if (tlb_timer <= 0) begin
          tlb_entry_t e;
          logic [PADDR_W-1:0] pa;
          tlb_busy = 0;
          pa = {tlb_vpn_q[PPN_W-1:0], 12'h000};
          e = '0;
          e.ppn = tlb_vpn_q[PPN_W-1:0];
          e.identity = !translated;
          e.r = 1;
          e.w = 1;
          e.x = 1;
          e.u = translated && csr.ls_priv == PRIV_U;
          e.a = 1;
          e.d = !translated || page_dirty(tlb_vpn_q) || tlb_dirty_q;
          if (translated && tlb_dirty_q) set_page_dirty(tlb_vpn_q);
          e.pmp_r = 1;
          e.pmp_w = 1;
          e.pmp_x = 1;
          e.io = !(pa >= (MainBase & ~PADDR_W'(12'hfff)) && pa < MainBase + PADDR_W'(MainBytes));
          dtlb.resp_valid = 1;
          dtlb.resp_id = tlb_id_q;
          dtlb.resp_vpn = tlb_vpn_q;
          dtlb.resp_access = tlb_access_q;
          dtlb.resp_entry = e;
          dtlb.resp_page_fault = translated && (tlb_vpn_q == fault_vpn);
          dtlb.resp_access_fault = 0;
        end
      end
      if ((tlb_flush_request || (chance(1) && kill_pct > 0)) && !dtlb.resp_valid) begin
        // a flush aborts the walk in flight
        dtlb.flush_all = 1;
        tlb_busy = 0;
        tlb_flush_request = 0;
      end
      tlb_ready_q = chance(70) && !tlb_busy;
      dtlb.req_ready = tlb_ready_q;
    end

    kill_now = 0;
    flush_now = 0;
    stop_commit = 0;
    if (rst_n && active) begin
      // commit, in order, up to four a cycle; atomics commit alone
      if (head_op < disp && complete(head_op) && (op_exc[head_op] || op_replay[head_op])) begin
        flush_now = 1;
        if (!op_exc[head_op] && op_kind[head_op] == OP_LOAD) begin
          flush.replay  = 1;
          flush.pc.addr = VADDR_W'(op_pc[head_op]);
          n_order_flushes++;
          if (marked_by_split_store(head_op)) n_split_store_marks++;
        end
        if (op_exc[head_op]) begin
          n_faults++;
          if (dirty_request_op == head_op) begin
            error($sformatf("op %0d at %h set a D bit and then faulted", head_op, op_addr[head_op]
                  ));
          end
          if (!op_expect_fault[head_op] &&
              !(fill_error_pct > 0 && op_kind[head_op] == OP_LOAD &&
                op_cause[head_op] == EXC_LOAD_ACCESS && op_tval[head_op] == op_addr[head_op]))
          begin
            error(
                $sformatf(
                "op %0d at %h faulted with cause %0d", head_op, op_addr[head_op], op_cause[head_op]
                ));
          end else if (op_expect_fault[head_op] && op_cause[head_op] != expected_cause(
                  head_op
              )) begin
            error($sformatf(
                  "op %0d cause %0d, expected %0d",
                  head_op,
                  op_cause[head_op],
                  expected_cause(
                      head_op
                  )
                  ));
          end else if (op_expect_fault[head_op] && op_tval[head_op] !== fault_tval(head_op)) begin
            error($sformatf(
                  "op %0d tval %h, expected %h", head_op, op_tval[head_op], fault_tval(head_op)));
          end else if (op_expect_fault[head_op] && crosses_dword(head_op)) begin
            if (fault_tval(head_op) == op_addr[head_op]) n_split_faults_lower++;
            else n_split_faults_upper++;
          end
          head_op++;
          last_commit_cycle = cycle;
        end
        undispatch(head_op);
      end else if (head_op < disp && chance(flush_pct) && !fence.side_effect_pending) begin
        // an interrupt taken before the head
        flush_now = 1;
        undispatch(head_op);
      end else begin
        int k;
        k = 0;
        while (k < COMMIT_WIDTH && head_op < disp && complete(
            head_op
        ) && !op_exc[head_op] && !op_replay[head_op] && !stop_commit) begin
          bit serial;
          serial = (op_kind[head_op] != OP_LOAD && op_kind[head_op] != OP_STORE) ||
              op_expect_fault[head_op];
          if (serial && k > 0) break;
          if (op_expect_fault[head_op]) begin
            error($sformatf("op %0d committed without its fault", head_op));
          end
          commit.valid[k] = 1;
          commit.load[k] = is_load_kind(op_kind[head_op]);
          commit.store[k] = is_store_kind(op_kind[head_op]);
          commit_slot_valid[k] = 1;
          commit_slot_op[k] = head_op;
          commit_pending = 1;
          head_op++;
          k++;
          n_commits++;
          last_commit_cycle = cycle;
          if (serial) stop_commit = 1;
        end
        for (int j = k; j < COMMIT_WIDTH; j++) commit_slot_valid[j] = 0;
        if (k == 0) commit_pending = 0;
      end
      if (flush_now) begin
        flush.valid = 1;
        n_flushes++;
      end

      // a mispredicted branch between two dispatched ops
      if (!flush_now && disp > head_op + 1 && chance(kill_pct)) begin
        int at;
        at = rand_range(head_op + 1, disp - 1);
        kill_now = 1;
        branch.valid = 1;
        branch.mispredict = 1;
        branch.lq = op_lq[at];
        branch.sq = op_sq[at];
        kill_cut = at;
        n_kills++;
      end

      // issue
      begin
        int choice;
        choice = pick_ready(0);
        if (choice >= 0 && !announce_seen) issue_load(choice);
        choice = pick_ready(1);
        if (choice >= 0) issue_sta(choice);
        choice = pick_ready(2);
        if (choice >= 0) issue_std(choice);
      end

      if (kill_now) undispatch(kill_cut);

      // dispatch
      if (!kill_now && !flush_now) begin
        int n;
        n = 0;
        loads = 0;
        stores = 0;
        while (n < RENAME_WIDTH && disp < program_len) begin
          bit ld;
          bit st;
          ld = is_load_kind(op_kind[disp]);
          st = is_store_kind(op_kind[disp]);
          if (ld && loads + 1 > int'(lsq_alloc.lq_free)) break;
          if (st && stores + 1 > int'(lsq_alloc.sq_free)) break;
          // dispatch writes at most two loads and two stores into the queues a cycle
          if (ld && loads == QUEUE_WRITES) break;
          if (st && stores == QUEUE_WRITES) break;
          if (rob_in_flight() >= ROB_DEPTH) break;
          lsq_alloc.ld_valid[n] = ld;
          lsq_alloc.st_valid[n] = st;
          lsq_alloc.op[n] = '0;
          lsq_alloc.op[n].m.pc = op_pc[disp];
          lsq_alloc.rob[n] = next_rob;
          op_lq[disp] = lsq_alloc.next_lq[loads];
          op_sq[disp] = lsq_alloc.next_sq[stores];
          op_rob[disp] = next_rob;
          next_rob = rob_next(next_rob);
          op_dispatched[disp] = 1;
          op_cycle[disp] = cycle;
          if (ld) loads++;
          if (st) stores++;
          disp++;
          n++;
        end
      end
    end

    // rob head
    commit.head_valid = rst_n && active && (head_op < disp);
    commit.head = (head_op < disp) ? op_rob[head_op] : next_rob;
  end

  function automatic int rob_in_flight();
    return disp - head_op;
  endfunction

  function automatic int pick_ready(int lane);
    int count;
    int pick;
    count = 0;
    pick  = -1;
    for (int i = head_op; i < disp; i++) begin
      bit ok;
      case (lane)
        0:
        ok = is_load_kind(op_kind[i]) && !op_issued_ld[i] && cycle >= op_cycle[i] + op_ld_delay[i];
        1:
        ok = is_store_kind(op_kind[i]) && !op_issued_sta[i] &&
            cycle >= op_cycle[i] + op_sta_delay[i];
        default:
        ok = is_store_kind(op_kind[i]) && !op_issued_std[i] &&
            cycle >= op_cycle[i] + op_std_delay[i];
      endcase
      if (ok) begin
        count++;
        if (int'($urandom % count) == 0) pick = i;
      end
    end
    return pick;
  endfunction

  function automatic uop_t base_uop(int i);
    uop_t u;
    u = '0;
    u.rob = op_rob[i];
    u.lq = op_lq[i];
    u.sq = op_sq[i];
    u.f.mem_size = mem_size_e'($clog2(op_size[i]));
    u.f.mem_unsigned = op_unsigned[i];
    // an amo's address is rs1 alone, and its imm carries aq and rl
    u.f.imm = 32'($signed(int'($urandom % 64) - 32));
    if (op_kind[i] != OP_LOAD && op_kind[i] != OP_STORE) u.f.imm = 32'($urandom % 4);
    case (op_kind[i])
      OP_LOAD:  u.f.fu = FU_LOAD;
      OP_STORE: u.f.fu = FU_STORE;
      OP_LR: begin
        u.f.fu = FU_AMO;
        u.f.op = op_t'(AMO_LR);
      end
      OP_SC: begin
        u.f.fu = FU_AMO;
        u.f.op = op_t'(AMO_SC);
      end
      default: begin
        u.f.fu = FU_AMO;
        u.f.op = op_t'(op_amo[i]);
      end
    endcase
    u.pdst = preg_t'(op_rob[i].idx);
    return u;
  endfunction

  function automatic xlen_t offset(uop_t u);
    return (u.f.fu == FU_AMO) ? '0 : {{32{u.f.imm[31]}}, u.f.imm};
  endfunction

  task automatic issue_load(int i);
    uop_t u;
    u = base_uop(i);
    u.pipe = PIPE_LD;
    u.part = UOP_MAIN;
    u.pdst_valid = 1;
    u.pdst_fp = op_fp[i] && op_kind[i] == OP_LOAD;
    exec_ld.valid = 1;
    exec_ld.uop = u;
    exec_ld.src1 = op_addr[i] - offset(u);
    exec_ld.src1_bypass = 0;
    op_issued_ld[i] = 1;
    op_ld_issue_cycle[i] = cycle;
  endtask

  task automatic issue_sta(int i);
    uop_t u;
    u = base_uop(i);
    u.pipe = PIPE_ST;
    u.part = UOP_STA;
    u.pdst_valid = (op_kind[i] != OP_STORE);
    exec_sta.valid = 1;
    exec_sta.uop = u;
    exec_sta.src1 = op_addr[i] - offset(u);
    exec_sta.src1_bypass = 0;
    op_issued_sta[i] = 1;
  endtask

  task automatic issue_std(int i);
    uop_t u;
    u = base_uop(i);
    u.pipe = PIPE_ST;
    u.part = UOP_STD;
    u.psrc2_valid = 1;
    u.psrc2_fp = op_fp[i];
    exec_std.valid = 1;
    exec_std.uop = u;
    exec_std.src2 = op_data[i];
    exec_std.src2_bypass = 0;
    // now and then take the data from the load pipe's write port of this cycle
    if (chance(30) && (op_fp[i] ? wb_ld_fp.valid : wb_ld.valid)) begin
      op_data[i] = op_fp[i] ? wb_ld_fp.data : wb_ld.data;
      exec_std.src2 = {$urandom, $urandom};
      exec_std.src2_bypass = 1;
      exec_std.src2_port = op_fp[i] ? 3'(FWB_LD) : 3'(IWB_LD);
      n_bypassed++;
    end
    op_issued_std[i] = 1;
  endtask

  // program generation
  task automatic default_knobs();
    nack_pct = 5;
    store_ready_pct = 70;
    store_latency_min = 0;
    store_latency_max = 6;
    fill_latency_min = 3;
    fill_latency_max = 25;
    evict_pct = 2;
    evict_after_fill = 0;
    kill_pct = 2;
    flush_pct = 1;
    head_ready_pct = 60;
    fill_error_pct = 0;
  endtask

  task automatic set_op(int i, op_kind_e kind, logic [63:0] addr, int size, logic [63:0] data,
                        int ld_delay, int sta_delay, int std_delay);
    op_kind[i] = kind;
    op_addr[i] = addr;
    op_size[i] = size;
    op_unsigned[i] = 0;
    op_fp[i] = 0;
    op_data[i] = data;
    op_amo[i] = AMO_ADD;
    op_ld_delay[i] = ld_delay;
    op_sta_delay[i] = sta_delay;
    op_std_delay[i] = std_delay;
    op_expect_fault[i] = 0;
    op_fault_page[i] = 0;
    op_dispatched[i] = 0;
    op_issued_ld[i] = 0;
    op_issued_sta[i] = 0;
    op_issued_std[i] = 0;
    op_done_main[i] = 0;
    op_done_sta[i] = 0;
    op_done_std[i] = 0;
    op_exc[i] = 0;
    op_replay[i] = 0;
    op_has_result[i] = 0;
    op_pc[i] = 48'h0000_8000_0000 + 48'(4 * i);
    op_forwarders[i] = 0;
    op_split_forwarders[i] = 0;
    op_ld_issue_cycle[i] = 0;
    op_sta_cycle[i] = 0;
  endtask

  task automatic random_op(int i);
    int r;
    int size;
    logic [63:0] a;
    r = int'($urandom % 100);
    size = 1 << ($urandom % 4);
    a = 64'(MainBase) + 64'($urandom % (MainBytes - 8));
    if (!chance(8)) a = a & ~64'(size - 1);
    set_op(i, (r < 50) ? OP_LOAD : OP_STORE, a, size, {$urandom, $urandom}, rand_range(4, 12),
           rand_range(4, 16), rand_range(4, 16));
    op_unsigned[i] = $urandom % 2;
    if (size >= 4 && chance(10)) op_fp[i] = 1;
    if (r >= 90 && r < 94) begin
      op_kind[i] = OP_AMO;
      op_size[i] = chance(50) ? 4 : 8;
      op_addr[i] = a & ~64'(op_size[i] - 1);
      op_amo[i]  = amo_op_e'(rand_range(int'(AMO_SWAP), int'(AMO_MAXU)));
      op_fp[i]   = 0;
    end else if (r >= 94 && r < 96) begin
      op_kind[i] = OP_LR;
      op_size[i] = chance(50) ? 4 : 8;
      op_addr[i] = a & ~64'(op_size[i] - 1);
      op_fp[i] = 0;
      op_unsigned[i] = 0;
    end else if (r >= 96 && r < 98) begin
      op_kind[i] = OP_SC;
      op_size[i] = chance(50) ? 4 : 8;
      op_addr[i] = a & ~64'(op_size[i] - 1);
      op_fp[i]   = 0;
    end else if (r >= 98) begin
      // uncached, naturally aligned
      op_addr[i] = 64'(IoBase) + 64'(($urandom % (IoBytes / 8)) * 8);
      op_size[i] = 8;
      op_fp[i]   = 0;
    end
    if (chance(1)) begin
      // beyond the physical address space
      op_addr[i] = 64'h0000_0100_0000_0000 | 64'($urandom % 256) << 3;
      op_expect_fault[i] = 1;
      op_fp[i] = 0;
      if (op_kind[i] != OP_LOAD) op_kind[i] = OP_STORE;
    end
  endtask

  task automatic run_program(string name, int timeout);
    int start;
    dirty_request_op = -1;
    head_op = 0;
    disp = 0;
    active = 1;
    start = cycle;
    last_commit_cycle = cycle;
    while (head_op < program_len) begin
      @(posedge clk);
      if (cycle - last_commit_cycle > timeout) begin
        error($sformatf(
              "%s: no commit for %0d cycles at op %0d of %0d", name, timeout, head_op, program_len
              ));
        $display("  head op kind %0d at %h size %0d, issued %0d%0d%0d, done %0d%0d%0d, replay %0d",
                 op_kind[head_op], op_addr[head_op], op_size[head_op], op_issued_ld[head_op],
                 op_issued_sta[head_op], op_issued_std[head_op], op_done_main[head_op],
                 op_done_sta[head_op], op_done_std[head_op], op_replay[head_op]);
        // the hung ops would otherwise spill into the next run
        active = 0;
        @(negedge clk);
        reset_dut(3);
        return;
      end
    end
    active = 0;
    // drain and compare the memory behind the cache with the reference; the last commit
    // is taken at this edge, so sq_empty shows it one cycle later
    @(posedge clk);
    for (int w = 0; w < 500 && !(fence.sq_empty && stores_pending.size() == 0); w++) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (!fence.sq_empty || stores_pending.size() != 0)
      error($sformatf("%s: stores never drained", name));
    for (int b = 0; b < MainBytes; b++) begin
      if (mem_main[b] !== ref_main[b]) begin
        error($sformatf(
              "%s: memory at %h holds %h, expected %h",
              name,
              MainBase + PADDR_W'(b),
              mem_main[b],
              ref_main[b]
              ));
        break;
      end
    end
    for (int b = 0; b < IoBytes; b++) begin
      if (mem_io[b] !== ref_io[b]) begin
        error($sformatf(
              "%s: device at %h holds %h, expected %h",
              name,
              IoBase + PADDR_W'(b),
              mem_io[b],
              ref_io[b]
              ));
        break;
      end
    end
    $display("%s: %0d ops in %0d cycles", name, program_len, cycle - start);
  endtask

  task automatic reset_dut(int cycles);
    rst_n = 0;
    repeat (cycles) @(posedge clk);
    stores_pending.delete();
    head_busy = 0;
    tlb_busy = 0;
    reservation = 0;
    for (int l = 0; l < Lines; l++) begin
      filling[l] = 0;
      present[l] = 0;
      evict_timer[l] = 0;
    end
    // nothing survives a reset but the memory itself
    for (int b = 0; b < MainBytes; b++) ref_main[b] = mem_main[b];
    for (int b = 0; b < IoBytes; b++) ref_io[b] = mem_io[b];
    undispatch(head_op);
    next_rob = '0;
    @(negedge clk);
    rst_n = 1;
  endtask

  // directed cases
  localparam logic [63:0] A = 64'h0000_0000_8000_0fc0;

  // rules LQ_ADDR_AT_AG and STA_SEARCH of the pipeline model: a younger load runs before
  // its older store's address is known
  task automatic case_store_address_late();
    for (int late = 4; late < 14; late++) begin
      set_op(0, OP_STORE, A, 8, 64'h1111_2222_3333_0000 + 64'(late), 0, late, 4);
      set_op(1, OP_LOAD, A + 2, 2, 0, 4, 0, 0);
      set_op(2, OP_LOAD, A, 8, 0, 4, 0, 0);
      program_len = 3;
      run_program($sformatf("store address %0d cycles late", late), 300);
    end
  endtask

  // rules KEEP_LANDED_DATA and VISIBLE_UNTIL_LANDING: loads meet a drain at every cycle
  // around its landing, and DRAIN_BYPASS: two stores to one doubleword drain back to back
  task automatic case_drain_landing();
    store_latency_min = 2;
    store_latency_max = 2;
    store_ready_pct = 100;
    nack_pct = 0;
    for (int gap = 4; gap < 20; gap++) begin
      set_op(0, OP_STORE, A + 8, 4, 64'h0000_0000_aabb_0000 + 64'(gap), 0, 4, 4);
      set_op(1, OP_STORE, A + 12, 4, 64'h0000_0000_ccdd_0000 + 64'(gap), 0, 4, 4);
      set_op(2, OP_LOAD, A + 8, 8, 0, gap, 0, 0);
      set_op(3, OP_LOAD, A + 10, 4, 0, gap + 1, 0, 0);
      program_len = 4;
      run_program($sformatf("drain landing, load %0d cycles on", gap), 300);
    end
    default_knobs();
  endtask

  // rule ATOMIC_NO_FORWARD: a load after an amo to its bytes must see the amo's result
  task automatic case_atomic_then_load();
    for (int gap = 4; gap < 10; gap++) begin
      set_op(0, OP_STORE, A + 16, 8, 64'd5, 0, 4, 4);
      set_op(1, OP_AMO, A + 16, 8, 64'd7, 0, 4, 4);
      op_amo[1] = AMO_ADD;
      set_op(2, OP_LOAD, A + 16, 4, 0, gap, 0, 0);
      set_op(3, OP_SC, A + 16, 8, 64'd9, 0, 4, 4);
      set_op(4, OP_LR, A + 16, 8, 0, 4, 0, 0);
      set_op(5, OP_SC, A + 16, 8, 64'd11, 0, 4, 4);
      set_op(6, OP_LOAD, A + 16, 8, 0, gap, 0, 0);
      program_len = 7;
      run_program($sformatf("atomic then load %0d", gap), 400);
    end
  endtask

  // rule WAKE_ON_REFILL: a miss whose line is evicted as soon as it arrives
  task automatic case_refill_then_evict();
    evict_after_fill = 1;
    for (int i = 0; i < Lines; i++) begin
      present[i] = 0;
      evicted_once[i] = 0;
    end
    set_op(0, OP_LOAD, A + 24, 8, 0, 4, 0, 0);
    set_op(1, OP_LOAD, A + 32, 8, 0, 5, 0, 0);
    set_op(2, OP_LOAD, MainBase, 8, 0, 6, 0, 0);
    program_len = 3;
    run_program("refill then evict", 2000);
    evict_after_fill = 0;
  endtask

  // misaligned accesses across the page and uncached ordering
  task automatic case_split_and_io();
    set_op(0, OP_STORE, 64'h8000_0ffc, 8, 64'h0102_0304_0506_0708, 0, 4, 4);
    set_op(1, OP_LOAD, 64'h8000_0ffe, 8, 0, 4, 0, 0);
    set_op(2, OP_LOAD, 64'h8000_0ff9, 4, 0, 4, 0, 0);
    set_op(3, OP_STORE, 64'(IoBase) + 8, 8, 64'hfeed_face_0000_0001, 0, 4, 4);
    set_op(4, OP_LOAD, 64'(IoBase) + 8, 8, 0, 4, 0, 0);
    set_op(5, OP_STORE, 64'h8000_0fff, 2, 64'hbeef, 0, 4, 4);
    set_op(6, OP_LOAD, 64'h8000_0ffe, 4, 0, 4, 0, 0);
    program_len = 7;
    run_program("split and uncached", 400);
  endtask

  // supervisor mode under Sv39: dirty-bit updates at the head and page faults
  task automatic case_translated();
    default_knobs();
    translated = 1;
    csr.ls_priv = PRIV_S;
    csr.satp_mode = 4'd8;
    for (int i = 0; i < 800; i++) begin
      random_op(i);
      if (op_addr[i] + 64'(op_size[i] - 1) >= 64'h8000_1000 && op_addr[i] < 64'h8000_2000) begin
        op_expect_fault[i] = 1;
      end
      if (op_expect_fault[i]) op_fault_page[i] = 1;
    end
    program_len = 800;
    run_program("translated", 3000);
    if (n_dirty_requests == 0) error("no dirty-bit update was asked for");
    translated = 0;
    csr.ls_priv = PRIV_M;
    csr.satp_mode = 4'd0;
  endtask

  // A loop body of five fixed ops and three random ones, so the same pcs meet again. Op 2
  // reads the bytes of a late store (a violation, then waits by prediction) merged with an
  // early one, and op 4 reads a store whose data comes late.
  task automatic case_ordering();
    localparam int Body = 8;
    localparam int Rounds = 150;
    logic [63:0] window;
    window = 64'(MainBase) + 64'h40;
    kill_pct = 1;
    flush_pct = 0;
    for (int r = 0; r < Rounds; r++) begin
      for (int k = 0; k < Body; k++) begin
        int i;
        i = r * Body + k;
        case (k)
          0: set_op(i, OP_STORE, window, 4, {$urandom, $urandom}, 0, rand_range(4, 5), 4);
          1: set_op(i, OP_STORE, window + 4, 4, {$urandom, $urandom}, 0, rand_range(18, 30), 4);
          2: set_op(i, OP_LOAD, window, 8, 0, 4, 0, 0);
          3: set_op(i, OP_STORE, window + 16, 8, {$urandom, $urandom}, 0, 4, rand_range(16, 24));
          4: set_op(i, OP_LOAD, window + 20, 2, 0, 6, 0, 0);
          default: begin
            random_op(i);
            op_kind[i] = chance(50) ? OP_LOAD : OP_STORE;
            op_size[i] = 1 << ($urandom % 4);
            op_addr[i] = window + 64'(($urandom % 32) & ~(op_size[i] - 1));
            op_expect_fault[i] = 0;
            op_fp[i] = 0;
          end
        endcase
        op_pc[i] = 48'h0000_8000_1000 + 48'(4 * k);
      end
    end
    program_len = Rounds * Body;
    run_program("ordering", 3000);
    $display(
        "ordering: violation events %0d, order flushes %0d, store-set waits %0d, store-data waits %0d, loads from two stores %0d",
        n_violation_events, n_order_flushes, n_set_wait_events, n_data_wait_events,
        n_two_store_forwards);
    if (n_violation_events == 0) error("no ordering violation was counted");
    if (n_order_flushes == 0) error("no load was flushed for ordering");
    if (n_set_wait_events == 0) error("no load waited by store-set prediction");
    if (n_data_wait_events == 0) error("no load waited for store data");
    if (n_two_store_forwards == 0) error("no load took bytes from two stores");
    default_knobs();
  endtask

  function automatic logic [63:0] split_boundary(int kind);
    case (kind)
      0: return 64'(MainBase) + 64'(8 * rand_range(1, MainBytes / 8 - 2));
      1: return chance(50) ? 64'h8000_0fc0 : 64'h8000_1040;
      default: return 64'h8000_1000;
    endcase
  endfunction

  // mostly accesses across the boundary, with aligned ones around it to forward from and into
  task automatic split_op(int i, logic [63:0] boundary);
    int size;
    logic [63:0] a;
    size = 1 << ($urandom % 4);
    if (size > 1 && chance(70)) a = boundary - 64'(rand_range(1, size - 1));
    else a = (boundary - 64'd8 + 64'(rand_range(0, 8))) & ~64'(size - 1);
    if (chance(50)) begin
      set_op(i, OP_LOAD, a, size, 0, rand_range(4, 12), 0, 0);
      op_unsigned[i] = $urandom % 2;
    end else begin
      set_op(i, OP_STORE, a, size, {$urandom, $urandom}, 0, chance(30) ? rand_range(16, 30
             ) : rand_range(4, 8), rand_range(4, 16));
    end
    if (size >= 4 && chance(15)) op_fp[i] = 1;
  endtask

  task automatic split_stream(string name, int segments);
    for (int segment = 0; segment < segments; segment++) begin
      logic [63:0] boundary;
      boundary = split_boundary(segment % 3);
      for (int k = 0; k < 12; k++) split_op(segment * 12 + k, boundary);
    end
    program_len = segments * 12;
    if (translated) begin
      for (int i = 0; i < program_len; i++) begin
        logic [63:0] last;
        last = op_addr[i] + 64'(op_size[i] - 1);
        if (op_addr[i][63:12] == 52'(fault_vpn) || last[63:12] == 52'(fault_vpn)) begin
          op_expect_fault[i] = 1;
          op_fault_page[i]   = 1;
        end
      end
    end
    run_program(name, 3000);
  endtask

  // Misaligned loads and stores of every size and offset across doublewords, lines and the
  // page, bare and then translated with either page faulting. Then a split store with a late
  // address and a younger load of each half's bytes, at every offset and crossing.
  task automatic case_misaligned();
    int violations;
    kill_pct  = 1;
    flush_pct = 1;
    split_stream("misaligned", 100);
    translated = 1;
    csr.ls_priv = PRIV_S;
    csr.satp_mode = 4'd8;
    split_stream("misaligned, upper page faults", 50);
    fault_vpn = VPN_W'(40'h00_8000_0000 >> 12);
    split_stream("misaligned, lower page faults", 50);
    fault_vpn = FaultVpn;
    translated = 0;
    csr.ls_priv = PRIV_M;
    csr.satp_mode = 4'd0;
    default_knobs();

    for (int kind = 0; kind < 3; kind++) begin
      logic [63:0] boundary;
      boundary   = (kind == 0) ? 64'h8000_0f98 : (kind == 1) ? 64'h8000_0fc0 : 64'h8000_1000;
      violations = n_violation_events;
      for (int k = 1; k < 8; k++) begin
        set_op(0, OP_STORE, boundary - 64'(k), 8, {$urandom, $urandom}, 0, rand_range(16, 24), 4);
        set_op(1, OP_LOAD, boundary, 1, 0, 4, 0, 0);
        set_op(2, OP_LOAD, boundary - 64'd1, 1, 0, 4, 0, 0);
        // fresh pcs every round, so no trained set holds the loads back
        for (int i = 0; i < 3; i++)
        op_pc[i] = 48'h0000_8040_0000 + 48'((kind * 8 + k) << 16) + 48'(4 * i);
        program_len = 3;
        run_program($sformatf("late split store, crossing %0d, offset %0d", kind, 8 - k), 400);
      end
      if (n_violation_events == violations) begin
        error($sformatf("no split store across boundary %h marked a younger load", boundary));
      end
    end

    // SPLIT_KEEP_UNTIL_HI_LANDS: loads of the upper half meet the split store's two drain
    // writes in every cycle around them
    store_latency_min = 2;
    store_latency_max = 2;
    store_ready_pct = 100;
    nack_pct = 0;
    for (int gap = 4; gap < 24; gap++) begin
      set_op(0, OP_STORE, 64'h8000_0ffc, 8, {$urandom, $urandom}, 0, 4, 4);
      set_op(1, OP_LOAD, 64'h8000_1000, 4, 0, gap, 0, 0);
      set_op(2, OP_LOAD, 64'h8000_1002, 2, 0, gap + 1, 0, 0);
      set_op(3, OP_LOAD, 64'h8000_0ffe, 4, 0, gap + 2, 0, 0);
      program_len = 4;
      run_program($sformatf("split drain, load %0d cycles on", gap), 300);
    end
    default_knobs();

    // SPLIT_LOAD_READ_AT_LO: the address of a store to a split load's lower bytes arrives
    // at every cycle around the load's passes
    for (int late = 4; late < 20; late++) begin
      set_op(0, OP_STORE, 64'h8000_0fb8, 8, {$urandom, $urandom}, 0, late, 4);
      set_op(1, OP_LOAD, 64'h8000_0fbc, 8, 0, 4, 0, 0);
      set_op(2, OP_STORE, 64'h8000_0ffe, 2, {$urandom, $urandom}, 0, late, 4);
      set_op(3, OP_LOAD, 64'h8000_0ffd, 4, 0, 4, 0, 0);
      for (int i = 0; i < 4; i++) op_pc[i] = 48'h0000_8080_0000 + 48'(late << 16) + 48'(4 * i);
      program_len = 4;
      run_program($sformatf("store to a split load's lower half, %0d cycles late", late), 400);
    end

    // D bits of a store across a page: with both pages clean it sets both, and with either page
    // faulting it sets neither
    translated = 1;
    csr.ls_priv = PRIV_S;
    csr.satp_mode = 4'd8;
    for (int kind = 0; kind < 3; kind++) begin
      int rereads;
      logic [VPN_W-1:0] lower;
      logic [VPN_W-1:0] upper;
      lower = VPN_W'(40'h00_8000_0000 >> 12);
      upper = VPN_W'(40'h00_8000_1000 >> 12);
      fault_vpn = (kind == 1) ? upper : (kind == 2) ? lower : VPN_W'(40'h00_8000_f000 >> 12);
      for (int offset = 1; offset < 8; offset++) begin
        dirty_pages.delete();
        tlb_flush_request = 1;
        repeat (4) @(posedge clk);
        rereads = n_reread_requests;
        set_op(0, OP_STORE, 64'h8000_1000 - 64'(offset), 8, {$urandom, $urandom}, 0, rand_range(
               4, 12), 4);
        if (kind != 0) begin
          op_expect_fault[0] = 1;
          op_fault_page[0]   = 1;
        end
        program_len = 1;
        run_program($sformatf("store across a page, D bits, kind %0d, offset %0d", kind, offset),
                    600);
        if (kind == 0 && !(page_dirty(lower) && page_dirty(upper))) begin
          error($sformatf("store across a page at offset %0d left a D bit clear", offset));
        end
        if (kind == 0 && n_reread_requests == rereads) begin
          error($sformatf(
                "store across a page at offset %0d did not read its upper page again", offset));
        end
        if (kind != 0 && (page_dirty(lower) || page_dirty(upper))) begin
          error($sformatf("faulting store across a page at offset %0d set a D bit", offset));
        end
      end
    end
    fault_vpn = FaultVpn;
    translated = 0;
    csr.ls_priv = PRIV_M;
    csr.satp_mode = 4'd0;

    $display(
        "misaligned: split loads %0d, split stores %0d, forwards into split loads %0d, from split stores %0d, violations %0d",
        n_split_loads_checked, n_split_stores_checked, n_forwards_into_split,
        n_forwards_from_split, n_violation_events);
    if (n_split_loads_checked == 0) error("no split load was checked");
    if (n_split_stores_checked == 0) error("no split store was checked");
  endtask

  // Split loads and stores behind an older store whose data is late. They run in the pipes,
  // so each completes while that store still holds the head, and loads 7 to 9 take bytes
  // forwarded from the split stores 4 to 6.
  task automatic case_split_in_pipe();
    int expected;
    int forwards_into;
    int forwards_from;
    forwards_into = n_forwards_into_split;
    forwards_from = n_forwards_from_split;
    nack_pct = 0;
    kill_pct = 0;
    flush_pct = 0;
    for (int round = 0; round < 4; round++) begin
      int done;
      int early;
      done  = n_split_done;
      early = n_split_before_head;
      set_op(0, OP_STORE, 64'h8000_0fe0, 8, {$urandom, $urandom}, 0, 4, 80);
      set_op(1, OP_LOAD, 64'h8000_0f9d, 8, 0, 4, 0, 0);
      set_op(2, OP_LOAD, 64'h8000_0fbe, 4, 0, 4, 0, 0);
      set_op(3, OP_LOAD, 64'h8000_0fff, 2, 0, 4, 0, 0);
      set_op(4, OP_STORE, 64'h8000_0fa5, 8, {$urandom, $urandom}, 0, 4, 4);
      set_op(5, OP_STORE, 64'h8000_0ffd, 4, {$urandom, $urandom}, 0, 4, 4);
      set_op(6, OP_STORE, 64'h8000_103f, 2, {$urandom, $urandom}, 0, 4, 4);
      set_op(7, OP_LOAD, 64'h8000_0fa7, 4, 0, 14, 0, 0);
      set_op(8, OP_LOAD, 64'h8000_0ffc, 8, 0, 14, 0, 0);
      set_op(9, OP_LOAD, 64'h8000_103e, 4, 0, 14, 0, 0);
      program_len = 10;
      expected = 9;
      run_program($sformatf("split in the pipes, round %0d", round), 600);
      if (n_split_before_head - early < expected) begin
        error($sformatf(
              "%0d of %0d split accesses completed before the head (%0d completions in all)",
              n_split_before_head - early,
              expected,
              n_split_done - done
              ));
      end
    end
    $display(
        "split in the pipes: %0d split loads took forwarded bytes, %0d loads took bytes from split stores",
        n_forwards_into_split - forwards_into, n_forwards_from_split - forwards_from);
    if (n_forwards_into_split == forwards_into) error("no split load took forwarded bytes");
    if (n_forwards_from_split == forwards_from) error("no load took bytes from a split store");
    default_knobs();
  endtask

  // Random streams in which about half the accesses cross a doubleword, a line or the page,
  // bare and then translated with either page faulting, under DTLB flushes, nacks and late
  // addresses. Split loads and stores must complete before they reach the head, and split
  // stores must mark younger loads.
  task automatic case_split_random();
    kill_pct  = 1;
    flush_pct = 1;
    nack_pct  = 10;
    split_stream("split random", 120);
    translated = 1;
    csr.ls_priv = PRIV_S;
    csr.satp_mode = 4'd8;
    split_stream("split random, upper page faults", 60);
    csr.ls_priv = PRIV_U;
    csr.satp_mode = 4'd9;
    fault_vpn = VPN_W'(40'h00_8000_0000 >> 12);
    split_stream("split random, lower page faults", 60);
    fault_vpn = FaultVpn;
    translated = 0;
    csr.ls_priv = PRIV_M;
    csr.satp_mode = 4'd0;
    default_knobs();

    $display(
        "split random: split loads checked %0d, completed before the head %0d; split stores checked %0d, completed before the head %0d",
        n_split_loads_checked, n_split_loads_early, n_split_stores_checked, n_split_stores_early);
    $display(
        "split random: loads marked by split stores %0d, split faults in the lower page %0d, upper page %0d, DTLB misses %0d, nacks %0d, D requests %0d, rereads %0d",
        n_split_store_marks, n_split_faults_lower, n_split_faults_upper, n_dtlb_miss_events,
        n_nacks, n_dirty_requests, n_reread_requests);
    if (n_split_loads_checked == 0) error("no split load was checked");
    if (n_split_stores_checked == 0) error("no split store was checked");
    if (n_split_loads_early == 0) error("no split load completed before the head");
    if (n_split_stores_early == 0) error("no split store completed before the head");
    if (n_split_store_marks == 0) error("no split store marked a younger load");
    if (n_split_faults_lower == 0) error("no split access faulted in its lower page");
    if (n_split_faults_upper == 0) error("no split access faulted in its upper page");
    if (n_dtlb_miss_events == 0) error("no DTLB miss was counted");
    if (n_nacks == 0) error("no load was nacked");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    active = 0;
    rst_n = 0;
    next_rob = '0;
    head_op = 0;
    disp = 0;
    reservation_ref_valid = 0;
    fault_vpn = FaultVpn;
    default_knobs();
    csr.priv = PRIV_M;
    csr.ls_priv = PRIV_M;
    csr.sum = 0;
    csr.mxr = 0;
    csr.satp_mode = 4'd0;
    fence.clear_reservation = 0;
    exec_ld.src2 = '0;
    exec_ld.src3 = '0;
    exec_sta.src2 = '0;
    exec_sta.src3 = '0;
    exec_std.src1 = '0;
    exec_std.src3 = '0;
    for (int b = 0; b < MainBytes; b++) begin
      mem_main[b] = 8'($urandom);
      ref_main[b] = mem_main[b];
    end
    for (int b = 0; b < IoBytes; b++) begin
      mem_io[b] = 8'($urandom);
      ref_io[b] = mem_io[b];
    end
    for (int l = 0; l < Lines; l++) begin
      present[l] = 0;
      filling[l] = 0;
      evict_timer[l] = 0;
      evicted_once[l] = 0;
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1;

    if (!$value$plusargs("only=%d", only)) only = -1;
    if (only < 0 || only == 0) case_store_address_late();
    if (only < 0 || only == 1) case_drain_landing();
    if (only < 0 || only == 2) case_atomic_then_load();
    if (only < 0 || only == 3) case_refill_then_evict();
    if (only < 0 || only == 4) case_split_and_io();
    if (only == 5) case_translated();
    if (only == 6) case_ordering();
    if (only == 7) case_misaligned();
    if (only == 8) case_split_in_pipe();
    if (only == 9) case_split_random();
    if (only >= 0 && only < 10) begin
      if (errors == 0) $display("PASS tb_lsu");
      else $fatal(1, "FAIL tb_lsu: %0d errors", errors);
      $finish;
    end

    // random streams
    for (int i = 0; i < 1500; i++) random_op(i);
    program_len = 1500;
    run_program("random", 3000);

    // reset in mid-traffic, then an access in the first cycle after it
    for (int i = 0; i < 600; i++) random_op(i);
    program_len = 600;
    fork
      run_program("random with reset", 3000);
      begin
        repeat (400) @(posedge clk);
        @(negedge clk);
        reset_dut(3);
      end
    join

    // heavy backpressure and bus errors on fills
    nack_pct = 20;
    store_ready_pct = 30;
    head_ready_pct = 30;
    fill_error_pct = 5;
    kill_pct = 5;
    for (int i = 0; i < 800; i++) random_op(i);
    program_len = 800;
    run_program("random with backpressure", 3000);

    case_translated();

    $display(
        "commits %0d, loads checked %0d, stores checked %0d, replays %0d, kills %0d, flushes %0d, faults %0d, bypassed data %0d",
        n_commits, n_loads_checked, n_stores_checked, n_replays_seen, n_kills, n_flushes, n_faults,
        n_bypassed);
    if (n_bypassed == 0) error("no store took bypassed data");
    if (errors == 0) $display("PASS tb_lsu");
    else $fatal(1, "FAIL tb_lsu: %0d errors", errors);
    $finish;
  end

endmodule
