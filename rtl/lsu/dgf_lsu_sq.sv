module dgf_lsu_sq
  import dgf_pkg::*;
  import dgf_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation
    input  logic   [RENAME_WIDTH-1:0] alloc_valid,
    output sq_id_t [RENAME_WIDTH-1:0] next_sq,
    output logic   [      SQ_IDX_W:0] sq_free,

    // commit and kill
    input logic    [COMMIT_WIDTH-1:0] commit_store,
    input logic                       head_valid,
    input rob_id_t                    head,
    input logic                       kill_valid,
    input sq_id_t                     kill_sq,
    input logic                       flush,

    // address and data passes
    input  sq_sta_t                sta,
    input  logic                   std_valid,
    input  logic    [SQ_IDX_W-1:0] std_sq,
    input  xlen_t                  std_data,
    input  rob_id_t                std_rob,
    output logic                   data_event,
    output logic    [SQ_IDX_W-1:0] data_event_sq,

    // store-set order
    input  set_name_t [QUEUE_WRITES-1:0] set_write,
    input  logic                         sta_known,
    input  logic      [    SQ_IDX_W-1:0] sta_known_sq,
    input  logic      [    SQ_IDX_W-1:0] pred_query,
    output logic                         pred_named,
    output sq_id_t                       pred_sq,
    output logic      [    SQ_DEPTH-1:0] addr_known,
    output logic                         restore_valid,
    output logic      [      SSID_W-1:0] restore_set,
    output sq_id_t                       restore_sq,

    // retried store passes
    input  logic      walk_pending,
    input  logic      retry_take,
    output sq_retry_t retry,

    // upper page of the store in SA1
    input  logic [SQ_IDX_W-1:0] upper_query,
    output logic                upper_fault,
    output logic                upper_page_fault,
    output logic                upper_io,
    output logic                upper_clean,

    // load search in DC1
    input  logic   [    DW_W-1:0]      search_dw,
    input  logic   [         7:0]      search_lanes,
    input  sq_id_t                     search_sq,
    output logic   [SQ_DEPTH-1:0][7:0] search_match,

    // forwarding in DC2
    input  logic   [SQ_DEPTH-1:0][7:0] forward_match,
    input  logic   [SQ_DEPTH-1:0]      forward_below,
    output logic   [         7:0]      forward_lanes,
    output xlen_t                      forward_data,
    output logic                       forward_std,
    output sq_id_t                     forward_std_sq,
    output logic                       forward_atomic,
    output sq_id_t                     forward_atomic_sq,

    // ordering state
    output sq_id_t sq_head,
    output sq_id_t frontier,
    output logic   empty,

    // completions owed to the rob
    output logic      report_valid,
    output rob_id_t   report_rob,
    output uop_part_e report_part,
    input  logic      report_taken,

    // atomics at the head
    output sq_atomic_t atomic,
    input  logic       atomic_take,
    input  logic       atomic_done,
    input  logic       atomic_sc_fail,
    input  xlen_t      atomic_value,

    // store drain
    output logic                 store_valid,
    input  logic                 store_ready,
    output logic  [ PADDR_W-1:3] store_paddr,
    output xlen_t                store_data,
    output logic  [         7:0] store_mask,
    output logic                 store_uncached,
    output logic  [SQ_IDX_W-1:0] store_id,
    input  logic                 store_done,
    input  logic  [SQ_IDX_W-1:0] store_done_id,

    // trace of committed writes
    output logic  [COMMIT_WIDTH-1:0]              trace_valid,
    output logic  [COMMIT_WIDTH-1:0][PADDR_W-1:0] trace_paddr,
    output xlen_t [COMMIT_WIDTH-1:0]              trace_data,
    output logic  [COMMIT_WIDTH-1:0][        3:0] trace_size
);

  typedef logic [SQ_IDX_W-1:0] sq_idx_t;

  // entry state
  logic      [    SQ_DEPTH-1:0] valid;
  logic      [    SQ_DEPTH-1:0] offset_known;
  logic      [    SQ_DEPTH-1:0] addr_valid;
  sta_wait_e [    SQ_DEPTH-1:0] sta_wait;
  logic      [    SQ_DEPTH-1:0] sta_busy;
  logic      [    SQ_DEPTH-1:0] sta_report;
  logic      [    SQ_DEPTH-1:0] data_valid;
  logic      [    SQ_DEPTH-1:0] fixup;
  logic      [    SQ_DEPTH-1:0] std_report;
  logic      [    SQ_DEPTH-1:0] is_atomic;
  logic      [    SQ_DEPTH-1:0] is_io;
  logic      [    SQ_DEPTH-1:0] is_split;
  logic      [    SQ_DEPTH-1:0] half_landed;
  logic      [    SQ_DEPTH-1:0] page_held;
  logic      [    SQ_DEPTH-1:0] hi_next;
  logic      [    SQ_DEPTH-1:0] low_clean;
  logic      [    SQ_DEPTH-1:0] hi_checked;
  logic      [    SQ_DEPTH-1:0] landed;
  logic      [    SQ_DEPTH-1:0] merged_next;
  logic      [    SQ_DEPTH-1:0] performed;
  logic      [    SQ_DEPTH-1:0] sc_failed;
  logic      [    SQ_DEPTH-1:0] atomic_busy;
  logic      [    SQ_DEPTH-1:0] pred_valid;
  logic      [    SQ_DEPTH-1:0] order_free;

  // entry contents
  logic      [     VADDR_W-1:0] addr               [   SQ_DEPTH];
  xlen_t                        data               [   SQ_DEPTH];
  mem_size_e                    size               [   SQ_DEPTH];
  amo_op_e                      amo                [   SQ_DEPTH];
  rob_id_t                      rob                [   SQ_DEPTH];
  preg_t                        pdst               [   SQ_DEPTH];
  logic      [    SQ_DEPTH-1:0] pdst_valid;
  sq_id_t                       pred               [   SQ_DEPTH];
  logic      [      SSID_W-1:0] set_id             [   SQ_DEPTH];
  logic      [UPPER_PAGE_W-1:0] page_slot          [   SQ_DEPTH];

  // upper pages of stores across a page
  logic      [ UPPER_PAGES-1:0] upper_valid;
  sq_idx_t                      upper_owner        [UPPER_PAGES];
  logic      [       PPN_W-1:0] upper_ppn          [UPPER_PAGES];
  logic      [ UPPER_PAGES-1:0] upper_faulted;
  logic      [ UPPER_PAGES-1:0] upper_page_faulted;
  logic      [ UPPER_PAGES-1:0] upper_is_io;
  logic      [ UPPER_PAGES-1:0] upper_is_clean;

  sq_id_t                       head_id;
  rob_id_t                      head_rob;
  sq_id_t                       commit_id;
  sq_id_t                       drain_id;
  sq_id_t                       tail_id;

  // kill
  logic      [    SQ_DEPTH-1:0] killed;
  sq_id_t                       commit_next;
  logic      [             2:0] commit_count;

  always_comb begin
    commit_count = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) commit_count = commit_count + 3'(commit_store[k]);
  end

  assign commit_next = sq_add(commit_id, commit_count);

  always_comb begin
    killed = '0;
    if (flush) killed = sq_span(commit_next, tail_id);
    else if (kill_valid) killed = sq_span(kill_sq, tail_id);
  end

  // owed work of uncommitted entries stops at once on a kill; a flush takes them all, so
  // the commits of this cycle need not be waited for
  logic [SQ_DEPTH-1:0] stale;

  assign stale = flush ? '1 : kill_valid ? sq_span(kill_sq, tail_id) : '0;

  // allocation
  logic [2:0] alloc_count;
  logic [SQ_DEPTH-1:0] allocated;

  always_comb begin
    alloc_count = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) alloc_count = alloc_count + 3'(alloc_valid[k]);
    allocated = sq_span(tail_id, sq_add(tail_id, alloc_count));
    if (flush || kill_valid) allocated = '0;
  end

  // release at the head
  logic [2:0] free_count;
  logic [SQ_DEPTH-1:0] freed;

  always_comb begin
    logic stop;
    free_count = '0;
    freed = '0;
    stop = 1'b0;
    for (int k = 0; k < 4; k++) begin
      sq_id_t id;
      id = sq_add(head_id, 3'(k));
      if (!stop && (id != commit_id) && landed[id.idx]) begin
        free_count = free_count + 3'd1;
        freed[id.idx] = 1'b1;
      end else begin
        stop = 1'b1;
      end
    end
  end

  // pointers
  sq_id_t tail_next;
  sq_id_t head_next;
  logic [SQ_IDX_W:0] count_next;

  always_comb begin
    head_next = sq_add(head_id, free_count);
    if (flush) tail_next = commit_next;
    else if (kill_valid) tail_next = kill_sq;
    else tail_next = sq_add(tail_id, alloc_count);
    count_next = (SQ_IDX_W + 1)'(tail_next - head_next);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_id   <= '0;
      commit_id <= '0;
      tail_id   <= '0;
      sq_free   <= (SQ_IDX_W + 1)'(SQ_DEPTH);
      empty     <= 1'b1;
      for (int k = 0; k < RENAME_WIDTH; k++) next_sq[k] <= sq_id_t'(k);
    end else begin
      head_id   <= head_next;
      commit_id <= commit_next;
      tail_id   <= tail_next;
      sq_free   <= (SQ_IDX_W + 1)'(SQ_DEPTH) - count_next;
      // committed stores only, since younger ones cannot drain past a fence at the head
      empty     <= (head_next == commit_next);
      for (int k = 0; k < RENAME_WIDTH; k++) next_sq[k] <= sq_add(tail_next, 3'(k));
    end
  end

  assign sq_head = head_id;

  // shared read port: fix-ups first, then the drain
  logic [SQ_DEPTH-1:0] fixup_pick;
  logic fixup_now;
  sq_idx_t read_index;
  xlen_t read_data;

  assign fixup_pick = sq_lowest_one(fixup & valid);
  assign fixup_now  = |fixup_pick;
  assign read_index = fixup_now ? sq_encode(fixup_pick) : drain_id.idx;
  assign read_data  = data[read_index];

  // data written now
  logic std_rotated;

  logic [2:0] std_offset;
  xlen_t std_lanes_data;
  xlen_t fixed_data;

  assign std_rotated = offset_known[std_sq];
  assign std_offset = addr[std_sq][2:0];
  assign std_lanes_data = std_rotated ? rotate_left_bytes(std_data, std_offset) : std_data;
  assign fixed_data = rotate_left_bytes(read_data, addr[read_index][2:0]);
  assign data_event = (std_valid && std_rotated) || fixup_now;
  assign data_event_sq = fixup_now ? read_index : std_sq;

  // the drain
  logic candidate;
  logic candidate_atomic;
  logic candidate_merge;
  sq_idx_t merge_first;
  logic [DW_W-1:0] drain_upper_dw;

  dgf_lsu_drain u_drain (
      .clk              (clk),
      .rst_n            (rst_n),
      .commit_id        (commit_id),
      .hold             (fixup_now),
      .drain_id         (drain_id),
      .entry_atomic     (is_atomic[drain_id.idx]),
      .entry_split      (is_split[drain_id.idx]),
      .entry_io         (is_io[drain_id.idx]),
      .entry_half_landed(half_landed[drain_id.idx]),
      .entry_offset     (addr[drain_id.idx][2:0]),
      .entry_size       (size[drain_id.idx]),
      .entry_dw         (addr[drain_id.idx][PADDR_W-1:3]),
      .entry_upper_dw   (drain_upper_dw),
      .entry_data       (read_data),
      .first_merged     (merged_next[merge_first]),
      .first_split      (is_split[merge_first]),
      .candidate        (candidate),
      .candidate_atomic (candidate_atomic),
      .merge            (candidate_merge),
      .merge_first      (merge_first),
      .store_valid      (store_valid),
      .store_ready      (store_ready),
      .store_paddr      (store_paddr),
      .store_data       (store_data),
      .store_mask       (store_mask),
      .store_uncached   (store_uncached),
      .store_id         (store_id)
  );

  // landing
  logic [SQ_DEPTH-1:0] lands;

  always_comb begin
    lands = '0;
    if (store_done) begin
      if (is_split[store_done_id]) begin
        lands[store_done_id] = half_landed[store_done_id];
      end else begin
        lands[store_done_id] = 1'b1;
        if (merged_next[store_done_id]) lands[sq_idx_t'(store_done_id+1'b1)] = 1'b1;
      end
    end
    if (candidate && candidate_atomic) lands[drain_id.idx] = 1'b1;
  end

  // upper pages: a store takes the last free one only as the oldest store without an address
  logic [SQ_DEPTH-1:0] frontier_at;
  logic [$clog2(UPPER_PAGES+1)-1:0] upper_free_count;
  logic upper_take;
  logic [UPPER_PAGE_W-1:0] upper_index;

  always_comb begin
    upper_free_count = '0;
    upper_index = '0;
    for (int r = UPPER_PAGES - 1; r >= 0; r--) begin
      if (!upper_valid[r]) begin
        upper_free_count = upper_free_count + 1'b1;
        upper_index = UPPER_PAGE_W'(r);
      end
    end
  end

  function automatic logic upper_room(sq_idx_t index);
    return (upper_free_count >= 2) || ((upper_free_count != 0) && frontier_at[index]);
  endfunction

  logic upper_kept;
  logic upper_update;
  logic [UPPER_PAGE_W-1:0] upper_write_index;

  // a store that holds a register rewrites it when its upper page is read again
  assign upper_kept = sta.valid && (sta.pass == SPASS_SPLIT_HI) && (sta.wait_kind == STA_SPLIT);
  assign upper_take = upper_kept && !page_held[sta.sq] && upper_room(sta.sq);
  assign upper_update = upper_kept && page_held[sta.sq];
  assign upper_write_index = upper_update ? page_slot[sta.sq] : upper_index;

  always_ff @(posedge clk) begin
    for (int r = 0; r < UPPER_PAGES; r++) begin
      if (!rst_n) begin
        upper_valid[r] <= 1'b0;
      end else if (upper_valid[r]) begin
        if (killed[upper_owner[r]] || lands[upper_owner[r]]) upper_valid[r] <= 1'b0;
      end else if (upper_take && (upper_index == UPPER_PAGE_W'(r))) begin
        upper_valid[r] <= 1'b1;
      end
      if ((upper_take || upper_update) && (upper_write_index == UPPER_PAGE_W'(r))) begin
        upper_owner[r]        <= sta.sq;
        upper_ppn[r]          <= sta.addr[PADDR_W-1:PAGE_OFFSET_W];
        upper_faulted[r]      <= sta.hi_fault;
        upper_page_faulted[r] <= sta.hi_page_fault;
        upper_is_io[r]        <= sta.io;
        upper_is_clean[r]     <= sta.hi_clean;
      end
    end
  end

  // reports owed to the rob
  logic [SQ_DEPTH-1:0] report_pick;
  sq_idx_t report_index;

  assign report_pick  = sq_lowest_one((sta_report | std_report) & valid & ~stale);
  assign report_index = sq_encode(report_pick);
  assign report_valid = |report_pick;
  assign report_rob   = rob[report_index];
  assign report_part  = sta_report[report_index] ? UOP_STA : UOP_STD;

  // retries of the address pass
  logic [SQ_DEPTH-1:0] retry_ready;
  logic [SQ_DEPTH-1:0] retry_pick;
  sq_idx_t retry_index;

  // The D update reads the page tables through the D-cache, so older stores drain first. The
  // store at the ROB head is then the head of this queue, and only that entry is compared.
  logic drained_at_head;

  assign drained_at_head = head_valid && (head == head_rob);

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      case (sta_wait[e])
        STA_TLB:   retry_ready[e] = !walk_pending;
        STA_ORDER: retry_ready[e] = order_free[e];
        STA_DIRTY: retry_ready[e] = drained_at_head && (head_id.idx == sq_idx_t'(e));
        STA_SPLIT: retry_ready[e] = page_held[e] || upper_room(sq_idx_t'(e));
        default:   retry_ready[e] = 1'b0;
      endcase
      retry_ready[e] = retry_ready[e] && valid[e] && !sta_busy[e];
    end
    retry_pick  = sq_lowest_one(retry_ready);
    retry_index = sq_encode(retry_pick);
  end

  // one read port serves retries and the atomic at the head
  sq_idx_t meta_index;

  assign meta_index = (|retry_pick) ? retry_index : head_id.idx;

  // D bits of a store across a page: the upper pte is read again when the lower page needs
  // its D bit, then the lower D bit is set, then the upper one
  always_comb begin
    logic dirty_step;
    dirty_step       = (sta_wait[retry_index] == STA_DIRTY);
    // A kill drops the pick rather than steering it, to keep the kill inputs off the path
    // through the entry read. The surviving retries wait one cycle.
    retry.valid      = |(retry_pick & ~stale);
    retry.sq         = retry_index;
    retry.ask_dirty  = dirty_step;
    retry.ask_reread = 1'b0;
    if (sta_wait[retry_index] == STA_ORDER) retry.pass = SPASS_RETRY;
    else if (crosses_page(addr[retry_index][PAGE_OFFSET_W-1:0], size[retry_index])) begin
      if (dirty_step && low_clean[retry_index] && !hi_checked[retry_index]) begin
        retry.pass       = SPASS_SPLIT_HI;
        retry.ask_dirty  = 1'b0;
        retry.ask_reread = 1'b1;
      end else if (dirty_step) begin
        retry.pass = low_clean[retry_index] ? SPASS_SPLIT_LO : SPASS_SPLIT_HI;
      end else begin
        retry.pass = hi_next[retry_index] ? SPASS_SPLIT_HI : SPASS_SPLIT_LO;
      end
    end else if (retry.ask_dirty) retry.pass = SPASS_DIRTY;
    else retry.pass = SPASS_RETRY;
    retry.vaddr      = addr[meta_index];
    retry.size       = size[meta_index];
    retry.atomic     = is_atomic[meta_index];
    retry.amo        = amo[meta_index];
    retry.rob        = rob[meta_index];
    retry.pdst       = pdst[meta_index];
    retry.pdst_valid = pdst_valid[meta_index];
  end

  // atomic at the head of both queues
  always_comb begin
    sq_idx_t at;
    at = head_id.idx;
    atomic.valid      = valid[at] && is_atomic[at] && addr_valid[at] && data_valid[at] &&
        !fixup[at] && !performed[at] && !atomic_busy[at] && (head_id != tail_id) &&
        head_valid && (head == head_rob) && !fixup_now && (drain_id == head_id) && !stale[at] &&
        !(|retry_pick);
    atomic.paddr = retry.vaddr[PADDR_W-1:0];
    atomic.size = retry.size;
    atomic.amo = retry.amo;
    // the atomic starts only without a retry, so its offset is read from the head directly and
    // the retry pick stays off this path
    atomic.data = rotate_right_bytes(read_data, addr[at][2:0]);
    atomic.rob = retry.rob;
    atomic.pdst = retry.pdst;
    atomic.pdst_valid = retry.pdst_valid;
  end

  // entry updates
  always_ff @(posedge clk) begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      logic sta_here;
      logic std_here;
      sta_here = sta.valid && (sta.sq == sq_idx_t'(e));
      std_here = std_valid && (std_sq == sq_idx_t'(e));

      if (!rst_n) begin
        valid[e] <= 1'b0;
      end else if (allocated[e]) begin
        valid[e]        <= 1'b1;
        offset_known[e] <= 1'b0;
        addr_valid[e]   <= 1'b0;
        sta_wait[e]     <= STA_NONE;
        sta_busy[e]     <= 1'b0;
        sta_report[e]   <= 1'b0;
        data_valid[e]   <= 1'b0;
        fixup[e]        <= 1'b0;
        std_report[e]   <= 1'b0;
        is_atomic[e]    <= 1'b0;
        is_io[e]        <= 1'b0;
        is_split[e]     <= 1'b0;
        half_landed[e]  <= 1'b0;
        page_held[e]    <= 1'b0;
        hi_next[e]      <= 1'b0;
        low_clean[e]    <= 1'b0;
        hi_checked[e]   <= 1'b0;
        landed[e]       <= 1'b0;
        merged_next[e]  <= 1'b0;
        performed[e]    <= 1'b0;
        sc_failed[e]    <= 1'b0;
        atomic_busy[e]  <= 1'b0;
        pred_valid[e]   <= 1'b0;
        order_free[e]   <= 1'b0;
      end else if (killed[e] || freed[e]) begin
        valid[e] <= 1'b0;
      end else begin
        // predecessor in the store set
        for (int w = 0; w < QUEUE_WRITES; w++) begin
          if (set_write[w].valid && (set_write[w].self == sq_idx_t'(e))) begin
            pred_valid[e] <= set_write[w].named;
          end
        end
        if (sta_known && pred_valid[e] && (pred[e].idx == sta_known_sq)) order_free[e] <= 1'b1;

        // address pass
        if (sta_here) begin
          sta_busy[e] <= 1'b0;
          if (sta.pass == SPASS_NORMAL) begin
            offset_known[e] <= 1'b1;
            is_atomic[e]    <= sta.atomic;
            if (data_valid[e] || std_here) fixup[e] <= 1'b1;
          end
          sta_wait[e] <= sta.wait_kind;
          if (sta.done) begin
            addr_valid[e] <= 1'b1;
            is_io[e]      <= sta.io;
            is_split[e]   <= crosses(sta.addr[2:0], sta.size);
          end
          if (sta.report) sta_report[e] <= 1'b1;
          if (upper_take) page_held[e] <= 1'b1;
          if (sta.pass == SPASS_SPLIT_HI) hi_next[e] <= !(upper_take || upper_update);
          else if (sta.pass == SPASS_SPLIT_LO) low_clean[e] <= sta.lo_clean;
          else if (sta.wait_kind == STA_SPLIT) hi_next[e] <= 1'b1;
        end else if (retry_take && retry.valid && (retry.sq == sq_idx_t'(e))) begin
          sta_busy[e] <= 1'b1;
          if (retry.ask_reread) hi_checked[e] <= 1'b1;
        end
        if (report_taken && report_pick[e]) begin
          if (sta_report[e]) sta_report[e] <= 1'b0;
          else std_report[e] <= 1'b0;
        end

        // data pass and fix-up
        if (std_here) begin
          data_valid[e] <= 1'b1;
          std_report[e] <= 1'b1;
        end
        if (fixup_now && fixup_pick[e]) fixup[e] <= 1'b0;

        // drain
        if (candidate_merge && (merge_first == sq_idx_t'(e))) merged_next[e] <= 1'b1;
        if (lands[e]) landed[e] <= 1'b1;
        if (store_done && (store_done_id == sq_idx_t'(e)) && is_split[e]) half_landed[e] <= 1'b1;

        // atomics
        if (atomic_take && (head_id.idx == sq_idx_t'(e))) atomic_busy[e] <= 1'b1;
        if (atomic_done && (head_id.idx == sq_idx_t'(e))) begin
          performed[e] <= 1'b1;
          sc_failed[e] <= atomic_sc_fail;
        end
      end
    end
  end

  // entry contents, not reset
  always_ff @(posedge clk) begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      for (int w = 0; w < QUEUE_WRITES; w++) begin
        if (set_write[w].valid && (set_write[w].self == sq_idx_t'(e))) begin
          pred[e]   <= set_write[w].sq;
          set_id[e] <= set_write[w].set;
        end
      end
      if (sta.valid && (sta.sq == sq_idx_t'(e)) && upper_take) page_slot[e] <= upper_index;
      if (sta.valid && (sta.sq == sq_idx_t'(e)) && (sta.pass != SPASS_SPLIT_HI)) begin
        addr[e] <= sta.addr;
        if (sta.pass == SPASS_NORMAL) begin
          size[e]       <= sta.size;
          amo[e]        <= sta.amo;
          rob[e]        <= sta.rob;
          pdst[e]       <= sta.pdst;
          pdst_valid[e] <= sta.pdst_valid;
        end
      end else if (std_valid && (std_sq == sq_idx_t'(e))) begin
        rob[e] <= std_rob;
      end
      if (std_valid && (std_sq == sq_idx_t'(e))) begin
        data[e] <= std_lanes_data;
      end else if (fixup_now && fixup_pick[e]) begin
        data[e] <= fixed_data;
      end
    end
  end

  // The rob id of the head entry is kept in a register of its own, so that the compares with
  // the rob head do not wait for a read through the new head index. It follows the entry
  // writes above.
  always_ff @(posedge clk) begin
    sq_idx_t at;
    at = head_next.idx;
    if (sta.valid && (sta.sq == at) && (sta.pass != SPASS_SPLIT_HI)) begin
      head_rob <= (sta.pass == SPASS_NORMAL) ? sta.rob : rob[at];
    end else if (std_valid && (std_sq == at)) begin
      head_rob <= std_rob;
    end else begin
      head_rob <= rob[at];
    end
  end

  // store-set order
  assign pred_named = pred_valid[pred_query];
  assign pred_sq    = pred[pred_query];
  assign addr_known = addr_valid;

  // After a kill, the oldest killed store of each set whose predecessor survives hands that
  // predecessor back to the set's LFST entry, one set a cycle. The killed entries keep their
  // contents until dispatch reuses them, which takes longer than the few sets to restore.
  logic [SQ_DEPTH-1:0] boundary;
  logic [SQ_DEPTH-1:0] restore_pending;
  logic [SQ_DEPTH-1:0] restore_pick;
  sq_idx_t restore_index;

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      boundary[e] = valid[e] && killed[e] && pred_valid[e] && sq_before(pred[e], kill_sq);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) restore_pending <= '0;
    else if (kill_valid) restore_pending <= boundary;
    else restore_pending <= restore_pending & ~restore_pick & ~allocated;
  end

  assign restore_pick = sq_lowest_one(restore_pending);
  assign restore_index = sq_encode(restore_pick);
  assign restore_set = set_id[restore_index];
  assign restore_sq = pred[restore_index];
  assign restore_valid = (|restore_pick) && !flush && !kill_valid && valid[restore_sq.idx] &&
      !addr_valid[restore_sq.idx] && (sq_entry_id(
      restore_sq.idx, head_id
  ) == restore_sq);

  // Ordering frontier: the oldest store whose address is unknown, else the tail. Its entry is
  // also kept decoded, which keeps the index compare off the retry pick.
  always_ff @(posedge clk) begin
    logic   [SQ_DEPTH-1:0] unknown;
    logic   [SQ_DEPTH-1:0] first;
    sq_id_t                rest;
    unknown = valid & ~addr_valid & ~stale;
    first   = sq_first_from(unknown, head_id.idx);
    rest    = (flush || kill_valid) ? tail_next : tail_id;
    if (!rst_n) begin
      frontier    <= '0;
      frontier_at <= SQ_DEPTH'(1);
    end else if (|unknown) begin
      frontier    <= sq_entry_id(sq_encode(first), head_id);
      frontier_at <= first;
    end else begin
      frontier    <= rest;
      frontier_at <= SQ_DEPTH'(1) << rest.idx;
    end
  end

  // load search, DC1. The upper doubleword of a split store is the next one of its page, or
  // the first one of its upper page.
  logic [SQ_DEPTH-1:0] older;
  logic [PAGE_OFFSET_W-4:0] search_down;
  logic [UPPER_PAGES-1:0] upper_page_match;

  assign older = sq_span(head_id, search_sq);
  assign search_down = search_dw[PAGE_OFFSET_W-4:0] - 1'b1;

  always_comb begin
    for (int r = 0; r < UPPER_PAGES; r++) begin
      upper_page_match[r] = (upper_ppn[r] == search_dw[DW_W-1:PAGE_OFFSET_W-3]);
    end
  end

  always_comb begin
    for (int e = 0; e < SQ_DEPTH; e++) begin
      logic [7:0] lanes;
      logic same_page;
      logic [PAGE_OFFSET_W-4:0] offset;
      offset = addr[e][PAGE_OFFSET_W-1:3];
      same_page = (addr[e][PADDR_W-1:PAGE_OFFSET_W] == search_dw[DW_W-1:PAGE_OFFSET_W-3]);
      lanes = '0;
      // once its lower write has landed, a younger store of another line may have landed over it
      if (same_page && (offset == search_dw[PAGE_OFFSET_W-4:0]) && !half_landed[e]) begin
        lanes = access_lanes(addr[e][2:0], size[e], 1'b0);
      end
      if (is_split[e] && (offset == search_down) &&
          ((&offset) ? upper_page_match[page_slot[e]] : same_page)) begin
        lanes = lanes | access_lanes(addr[e][2:0], size[e], 1'b1);
      end
      search_match[e] = (valid[e] && addr_valid[e] && !landed[e] && older[e]) ?
          (lanes & search_lanes) : 8'h00;
    end
  end

  assign upper_fault = page_held[upper_query] && upper_faulted[page_slot[upper_query]];
  assign upper_page_fault = upper_page_faulted[page_slot[upper_query]];
  assign upper_io = page_held[upper_query] && upper_is_io[page_slot[upper_query]];
  assign upper_clean = page_held[upper_query] && upper_is_clean[page_slot[upper_query]];

  assign drain_upper_dw = {
    (&addr[drain_id.idx][PAGE_OFFSET_W-1:3]) ? upper_ppn[page_slot[drain_id.idx]] :
        addr[drain_id.idx][PADDR_W-1:PAGE_OFFSET_W],
    addr[drain_id.idx][PAGE_OFFSET_W-1:3] + 1'b1
  };

  // forwarding, DC2
  dgf_lsu_forward u_forward (
      .match       (forward_match),
      .below       (forward_below),
      .data        (data),
      .atomic_entry(is_atomic),
      .data_missing(~(data_valid & ~fixup)),
      .head        (head_id),
      .lanes       (forward_lanes),
      .value       (forward_data),
      .data_wait   (forward_std),
      .data_wait_sq(forward_std_sq),
      .atomic      (forward_atomic),
      .atomic_sq   (forward_atomic_sq)
  );

  // trace of the writes committed in each slot
  always_comb begin
    logic [2:0] earlier;
    earlier = '0;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      sq_idx_t at;
      at = sq_add(commit_id, earlier).idx;
      trace_valid[k] = commit_store[k] && !(is_atomic[at] && sc_failed[at]);
      trace_paddr[k] = addr[at][PADDR_W-1:0];
      trace_data[k] = is_atomic[at] ? atomic_value :
          fixup[at] ? data[at] : rotate_right_bytes(data[at], addr[at][2:0]);
      trace_size[k] = 4'(1) << size[at];
      earlier = earlier + 3'(commit_store[k]);
    end
  end

endmodule
