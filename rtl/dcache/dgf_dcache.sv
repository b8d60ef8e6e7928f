module dgf_dcache
  import dgf_pkg::*;
  import dgf_dcache_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          dgf_dcache_if.dcache lsu,
          dgf_ptw_if.dcache    ptw,
          dgf_mem_if.l1        mem,
          dgf_fence_if.dcache  fence,
          dgf_buserr_if.source buserr,
          dgf_event_if.dcache  events
);

  // arrays
  logic tag_en;
  logic tag_we;
  dc_set_t tag_addr;
  dc_tag_entry_t [DcWays-1:0] tag_wdata;
  dc_tag_entry_t [DcWays-1:0] tag_rdata;

  logic [DcWays-1:0] data_en;
  logic [DcWays-1:0] data_we;
  logic [DcWays-1:0][DcSetWidth+DcRowWidth-1:0] data_addr;
  dc_row_t [DcWays-1:0] data_wdata;
  dc_row_t [DcWays-1:0] data_rdata;

  logic walking;
  dc_set_t walk_set;
  logic [DcSets-1:0][DcWays-1:0] dirty_bits;

  dgf_ram_1p #(
      .DEPTH(DcSets),
      .WIDTH(DcWays * $bits(dc_tag_entry_t))
  ) tag_ram (
      .clk  (clk),
      .en   (tag_en),
      .we   (tag_we),
      .addr (tag_addr),
      .wdata(tag_wdata),
      .rdata(tag_rdata)
  );

  for (genvar w = 0; w < DcWays; w++) begin : g_way
    dgf_ram_1p #(
        .DEPTH(DcDataDepth),
        .WIDTH(DcRowBits)
    ) data_ram (
        .clk  (clk),
        .en   (data_en[w]),
        .we   (data_we[w]),
        .addr (data_addr[w]),
        .wdata(data_wdata[w]),
        .rdata(data_rdata[w])
    );
  end

  // miss status registers
  mshr_state_e [DC_MSHRS-1:0] mshr_state;
  line_addr_t [DC_MSHRS-1:0] mshr_line;
  dc_way_t [DC_MSHRS-1:0] mshr_way;
  logic [DC_MSHRS-1:0] mshr_prefetch;

  // requests to the l2
  logic request_take;
  request_source_e request_source;
  mshr_id_t request_mshr;

  // refill install
  logic install_active;
  logic [1:0] install_phase;
  logic install_error;
  logic install_writes;
  logic install_prefetch;
  dc_set_t install_set;
  dc_way_t install_way;
  dc_tag_t install_tag;
  dc_row_t install_row;
  logic line_response;
  logic refill_valid_q;
  mshr_id_t refill_mshr_q;
  logic refill_error_q;
  logic [DC_MSHRS-1:0] send_ready;
  logic [DC_MSHRS-1:0] evict_pending;
  logic probe_for_mshr;
  dc_set_t probe_set;
  logic [DcWays-1:0] probe_dirty;

  assign line_response  = mem.resp_valid && (mem.resp_kind == MEM_READ_LINE);
  assign install_writes = install_active && !install_error;

  // store drain queue
  drain_pointer_t drain_issue;
  logic drain_can_issue;
  word_addr_t drain_issue_addr;
  xlen_t drain_write_data;
  logic [7:0] drain_write_mask;

  // walker and head requests
  logic head_can_issue;
  logic ptw_can_issue;
  word_addr_t head_issue_addr;
  word_addr_t ptw_issue_addr;
  logic head_writes;
  logic ptw_writes;
  logic head_write_ok;
  logic ptw_write_ok;
  logic [7:0] head_write_mask;
  xlen_t head_write_data;
  xlen_t ptw_write_data;
  logic hold_valid;
  dc_set_t hold_set;
  dc_way_t hold_way;
  logic io_load_pending;
  paddr_t io_load_addr;
  mem_size_e io_load_size;
  logic replay_head;
  logic replay_ptw;

  // eviction and write-back buffer
  logic evict_tag_wanted;
  logic evict_rows_wanted;
  logic evict_busy;
  logic evict_dirty_clear;
  logic evict_mshr_done;
  mshr_id_t evict_mshr;
  logic [DcRowWidth-1:0] evict_row;
  dc_set_t evict_set;
  dc_way_t evict_way;
  writeback_state_e wb_state;
  line_addr_t wb_line;
  logic [LINE_BYTES*8-1:0] wb_data;

  dc_set_t clean_set;

  // store and atomic pipe
  pipe_op_t s1;
  pipe_op_t s2;
  pipe_op_t s3;
  logic [$clog2(StarveLimit+1)-1:0] starve_count;

  // load pipe
  logic dc1_valid;
  logic dc1_tag_ok;
  logic [PAGE_OFFSET_W-1:3] dc1_index;
  logic dc2_valid;
  load_result_e dc2_result;
  dc_way_t dc2_way;
  logic [DcSetWidth+DcRowWidth-1:0] dc2_row;
  logic dc2_half;
  mshr_id_t dc2_mshr;
  dc_way_t dc3_way;
  logic dc3_half;

  // tag port arbitration
  tag_owner_e tag_owner;
  tag_owner_e tag_owner_q;
  dc_set_t lookup_set_q;
  logic pipe_wants;
  logic evict_wants;
  logic starved;
  pipe_kind_e issue_kind;
  word_addr_t issue_addr;

  // prefetcher
  logic near_valid;
  line_addr_t near_line;
  logic far_valid;
  line_addr_t far_line;
  logic near_urgent;
  logic [$clog2(PfWaitLimit+1)-1:0] near_wait;
  dc_tag_t near_tag_q;
  logic late_merge;
  logic first_hit;
  logic lookup_drain;

  assign pipe_wants = head_can_issue || ptw_can_issue || drain_can_issue;
  assign evict_wants = evict_tag_wanted;
  assign starved = (starve_count == StarveLimit[$bits(starve_count)-1:0]);

  always_comb begin
    if (head_can_issue) begin
      issue_kind = OP_HEAD;
      issue_addr = head_issue_addr;
    end else if (ptw_can_issue) begin
      issue_kind = OP_PTW;
      issue_addr = ptw_issue_addr;
    end else begin
      issue_kind = OP_DRAIN;
      issue_addr = drain_issue_addr;
    end
  end

  // the install holds the port for its read and write; evictions are rare and go next
  always_comb begin
    if (walking) begin
      tag_owner = TAG_WALK;
    end else if (install_active && (install_phase == 2'd0)) begin
      tag_owner = TAG_INSTALL_READ;
    end else if (install_active && (install_phase == 2'd1)) begin
      tag_owner = TAG_INSTALL_WRITE;
    end else if (evict_wants) begin
      tag_owner = TAG_EVICT;
    end else if (pipe_wants && (starved || !lsu.load_valid)) begin
      tag_owner = TAG_PIPE;
    end else if (near_valid && (near_urgent || !lsu.load_valid)) begin
      tag_owner = TAG_PREFETCH;
    end else if (lsu.load_valid) begin
      tag_owner = TAG_LOAD;
    end else begin
      tag_owner = TAG_IDLE;
    end
  end

  always_comb begin
    // a failed fill leaves its way empty, because the old line may have been fetched again
    tag_wdata = tag_rdata;
    tag_wdata[install_way] = '{valid: !install_error, tag: install_tag};
    if (walking) tag_wdata = '0;
    tag_en = (tag_owner != TAG_IDLE);
    tag_we = (tag_owner == TAG_INSTALL_WRITE) || (tag_owner == TAG_WALK);
    case (tag_owner)
      TAG_WALK: tag_addr = walk_set;
      TAG_LOAD: tag_addr = lsu.load_index[PAGE_OFFSET_W-1:LINE_OFFSET_W];
      TAG_PIPE: tag_addr = set_of(issue_addr);
      TAG_EVICT: tag_addr = evict_set;
      TAG_PREFETCH: tag_addr = near_line[PAGE_OFFSET_W-1:LINE_OFFSET_W];
      default: tag_addr = install_set;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking  <= 1'b1;
      walk_set <= '0;
    end else if (walking) begin
      walk_set <= walk_set + 1'b1;
      if (walk_set == dc_set_t'(DcSets - 1)) walking <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_owner_q  <= TAG_IDLE;
      lookup_set_q <= '0;
      starve_count <= '0;
    end else begin
      tag_owner_q  <= tag_owner;
      lookup_set_q <= tag_addr;
      if (tag_owner == TAG_PIPE) begin
        starve_count <= '0;
      end else if (pipe_wants && (tag_owner == TAG_LOAD) && !starved) begin
        starve_count <= starve_count + 1'b1;
      end
    end
  end

  // a waiting near prefetch takes the port from a load after a few cycles; the load is nacked
  assign near_urgent = (near_wait == PfWaitLimit[$bits(near_wait)-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      near_wait <= '0;
    end else if (!near_valid || (tag_owner == TAG_PREFETCH)) begin
      near_wait <= '0;
    end else if (!near_urgent) begin
      near_wait <= near_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    near_tag_q <= near_line[PADDR_W-1:PAGE_OFFSET_W];
  end

  // lookup: whichever access read the tags last cycle compares now
  logic lookup_load;
  logic lookup_pipe;
  logic lookup_prefetch;
  logic prefetch_room;
  logic lookup_valid;
  dc_set_t lookup_set;
  dc_tag_t lookup_tag;
  line_addr_t lookup_line;
  logic [DcWays-1:0] hit_vector;
  logic [DcWays-1:0] stale_vector;
  logic [DcWays-1:0] reserved;
  logic [DcWays-1:0] tag_valid;
  logic lookup_hit;
  dc_way_t hit_way;
  logic [DC_MSHRS-1:0] match_vector;
  logic [DC_MSHRS-1:0] free_vector;
  logic lookup_match;
  mshr_id_t match_id;
  logic match_filling;
  logic any_free;
  mshr_id_t free_id;
  logic victim_ok;
  dc_way_t victim_way;
  logic allocate;
  logic [DcWayWidth-1:0] victim_pointer;

  // the source is known from the last cycle's port owner; a kill only gates the result late
  assign lookup_load = (tag_owner_q == TAG_LOAD) && dc1_valid && !lsu.load_kill;
  assign lookup_pipe = (tag_owner_q == TAG_PIPE) && s1.valid;
  assign lookup_prefetch = (tag_owner_q == TAG_PREFETCH);
  assign lookup_valid = lookup_load || lookup_pipe || lookup_prefetch;
  assign lookup_set = lookup_set_q;
  assign lookup_tag = (tag_owner_q == TAG_LOAD) ? lsu.load_ptag :
      (tag_owner_q == TAG_PREFETCH) ? near_tag_q : tag_of(
      s1.addr
  );
  assign lookup_line = {lookup_tag, lookup_set};

  always_comb begin
    for (int w = 0; w < DcWays; w++) begin
      tag_valid[w] = tag_rdata[w].valid;
      // a way promised to a fill holds no line a lookup may use
      hit_vector[w] = tag_rdata[w].valid && (tag_rdata[w].tag == lookup_tag) && !reserved[w];
      // a dirty victim of this line not yet written back
      stale_vector[w] = tag_rdata[w].valid && reserved[w] && dirty_bits[lookup_set][w] &&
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
      .set        (lookup_set),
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

  // pipe kills: the install owns its way's port, and an access that loses
  // the port replays with every younger one
  logic kill_s3;
  logic kill_s2;
  logic kill_s1;
  logic s2_bypass;
  logic s1_drain_leaves;
  logic s1_wait;
  logic pipe_issue;
  logic rewind;
  drain_pointer_t rewind_entry;

  // the install and stage 3 share one write-data path, so stage 3 yields in every install cycle
  assign kill_s3 = s3.valid && s3.writes && install_writes;
  // only a drain forwards its row, because it always writes; an atomic or walker write
  // ahead in the same way sends the next access round again
  assign s2_bypass = s3.valid && (s3.kind == OP_DRAIN) && (s3.way == s2.way) && (row_addr_of(
      s3.addr
  ) == row_addr_of(
      s2.addr
  ));
  assign kill_s2 = kill_s3 || (s2.valid && !s2_bypass &&
      ((install_writes && (install_way == s2.way)) ||
       (s3.valid && s3.writes && (s3.way == s2.way))));
  assign kill_s1 = kill_s2;
  assign s1_wait = lookup_pipe && !lookup_hit && ((lookup_match && !match_filling) || allocate);
  assign s1_drain_leaves = s1.valid && (s1.kind == OP_DRAIN) && (kill_s1 || !lookup_hit);
  assign pipe_issue = (tag_owner == TAG_PIPE);

  always_comb begin
    rewind = 1'b0;
    rewind_entry = drain_issue;
    if (kill_s3 && (s3.kind == OP_DRAIN)) begin
      rewind = 1'b1;
      rewind_entry = s3.entry;
    end else if (kill_s2 && s2.valid && (s2.kind == OP_DRAIN)) begin
      rewind = 1'b1;
      rewind_entry = s2.entry;
    end else if (s1_drain_leaves) begin
      rewind = 1'b1;
      rewind_entry = s1.entry;
    end else if (kill_s1 && pipe_issue && (issue_kind == OP_DRAIN)) begin
      rewind = 1'b1;
      rewind_entry = drain_issue;
    end
  end

  logic rewind_older;
  assign rewind_older = (kill_s3 && (s3.kind == OP_DRAIN)) ||
      (kill_s2 && s2.valid && (s2.kind == OP_DRAIN));

  // a younger drain issued behind one that leaves the pipe must not go on
  logic kill_issue;
  assign kill_issue = kill_s1 || (s1_drain_leaves && (issue_kind == OP_DRAIN));

  // pipe stage 3: merge, atomic alu and write
  dc_row_t bypass_row;
  dc_row_t s3_row;
  xlen_t s3_word;
  logic s3_write;
  logic s3_done;

  // an eviction reads only when stage 3 will be empty, so the two share one way select
  dc_row_t way_row;
  assign way_row = data_rdata[s3.valid?s3.way : evict_way];
  assign s3_row  = s3.bypass ? bypass_row : way_row;
  assign s3_word = s3.addr[3] ? s3_row[127:64] : s3_row[63:0];

  // every write is a byte pattern from held sources over the row just read, which
  // keeps the read data one select away from the array
  logic [7:0] word_mask;
  xlen_t word_data;
  logic [DcRowBits/8-1:0] row_mask;

  always_comb begin
    case (s3.kind)
      OP_DRAIN: begin
        word_mask = drain_write_mask;
        word_data = drain_write_data;
      end
      OP_PTW: begin
        word_mask = '1;
        word_data = ptw_write_data;
      end
      default: begin
        word_mask = head_write_mask;
        word_data = head_write_data;
      end
    endcase
    row_mask = s3.addr[3] ? {word_mask, 8'h00} : {8'h00, word_mask};
  end

  always_comb begin
    case (s3.kind)
      OP_DRAIN: s3_write = 1'b1;
      OP_PTW:   s3_write = ptw_write_ok;
      default:  s3_write = head_write_ok;
    endcase
    s3_write = s3_write && s3.valid && s3.writes && !kill_s3;
  end

  assign s3_done = s3.valid && !kill_s3;

  dc_row_t s3_merged_row;
  always_comb begin
    for (int b = 0; b < DcRowBits / 8; b++) begin
      s3_merged_row[b*8+:8] = row_mask[b] ? word_data[(b%8)*8+:8] : s3_row[b*8+:8];
    end
  end

  // data port arbitration, per way
  logic load_conflict;
  logic [DcWays-1:0] way_busy;
  logic evict_read;

  always_comb begin
    for (int w = 0; w < DcWays; w++) begin
      way_busy[w] = (install_writes && (install_way == dc_way_t'(w))) ||
          (s3.valid && s3.writes && (s3.way == dc_way_t'(w))) ||
          (s2.valid && !s2_bypass && (s2.way == dc_way_t'(w)));
    end
  end

  assign load_conflict = way_busy[dc2_way];
  assign evict_read = evict_rows_wanted && !way_busy[evict_way] && !s2.valid &&
      !(dc2_valid && (dc2_result == LOAD_HIT) && (dc2_way == evict_way));

  dc_row_t write_row;
  assign write_row = install_writes ? install_row : s3_merged_row;

  always_comb begin
    for (int w = 0; w < DcWays; w++) begin
      data_en[w] = 1'b0;
      data_we[w] = 1'b0;
      data_addr[w] = dc2_row;
      data_wdata[w] = write_row;
      if (install_writes && (install_way == dc_way_t'(w))) begin
        data_en[w]   = 1'b1;
        data_we[w]   = 1'b1;
        data_addr[w] = {install_set, install_phase};
      end else if (s3.valid && s3.writes && (s3.way == dc_way_t'(w))) begin
        data_en[w]   = s3_write;
        data_we[w]   = 1'b1;
        data_addr[w] = row_addr_of(s3.addr);
      end else if (s2.valid && !s2_bypass && (s2.way == dc_way_t'(w))) begin
        data_en[w]   = 1'b1;
        data_addr[w] = row_addr_of(s2.addr);
      end else if (dc2_valid && (dc2_result == LOAD_HIT) && (dc2_way == dc_way_t'(w))) begin
        data_en[w]   = 1'b1;
        data_addr[w] = dc2_row;
      end else if (evict_read && (evict_way == dc_way_t'(w))) begin
        data_en[w]   = 1'b1;
        data_addr[w] = {evict_set, evict_row};
      end
    end
  end

  // load pipe
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc1_valid <= 1'b0;
      dc2_valid <= 1'b0;
    end else begin
      dc1_valid <= lsu.load_valid;
      dc2_valid <= dc1_valid && !lsu.load_kill;
    end
  end

  always_ff @(posedge clk) begin
    dc1_index  <= lsu.load_index[PAGE_OFFSET_W-1:3];
    dc1_tag_ok <= (tag_owner == TAG_LOAD);
    dc2_way    <= hit_way;
    dc2_row    <= dc1_index[PAGE_OFFSET_W-1:4];
    dc2_half   <= dc1_index[3];
    dc3_way    <= dc2_way;
    dc3_half   <= dc2_half;
    if (!dc1_tag_ok) begin
      dc2_result <= LOAD_NACK;
      dc2_mshr   <= '0;
    end else if (lookup_hit) begin
      dc2_result <= LOAD_HIT;
      dc2_mshr   <= '0;
    end else if (lookup_match && !match_filling) begin
      dc2_result <= LOAD_MISS;
      dc2_mshr   <= match_id;
    end else if (allocate) begin
      dc2_result <= LOAD_MISS;
      dc2_mshr   <= free_id;
    end else begin
      dc2_result <= LOAD_NACK;
      dc2_mshr   <= '0;
    end
  end

  assign lsu.load_hit = dc2_valid && (dc2_result == LOAD_HIT) && !load_conflict;
  assign lsu.load_miss = dc2_valid && (dc2_result == LOAD_MISS);
  assign lsu.load_nack = dc2_valid && ((dc2_result == LOAD_NACK) ||
      ((dc2_result == LOAD_HIT) && load_conflict));
  assign lsu.load_mshr = dc2_mshr;
  assign lsu.load_data = dc3_half ? data_rdata[dc3_way][127:64] : data_rdata[dc3_way][63:0];

  // store and atomic pipe stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1 <= '0;
      s2 <= '0;
      s3 <= '0;
    end else begin
      s1 <= '0;
      if (pipe_issue && !kill_issue) begin
        s1.valid <= 1'b1;
        s1.kind <= issue_kind;
        s1.addr <= issue_addr;
        s1.entry <= drain_issue;
        s1.writes <= (issue_kind == OP_DRAIN) || ((issue_kind == OP_PTW) && ptw_writes) ||
            ((issue_kind == OP_HEAD) && head_writes);
      end

      s2 <= '0;
      if (s1.valid && !kill_s1 && lookup_hit) begin
        s2 <= s1;
        s2.way <= hit_way;
      end

      s3 <= '0;
      if (s2.valid && !kill_s2) begin
        s3 <= s2;
        s3.bypass <= s2_bypass;
      end
    end
  end

  // only a row that stage 3 held in the last cycle is ever forwarded
  always_ff @(posedge clk) begin
    bypass_row <= s3_merged_row;
  end

  // store drain queue
  logic drain_drop;
  logic drains_in_flight;
  logic io_store_pending;
  word_addr_t io_store_addr;
  xlen_t io_store_data;
  logic [7:0] io_store_mask;

  assign drains_in_flight = (s1.valid && (s1.kind == OP_DRAIN)) ||
      (s2.valid && (s2.kind == OP_DRAIN)) || (s3.valid && (s3.kind == OP_DRAIN));

  dgf_dcache_drain drain (
      .clk           (clk),
      .rst_n         (rst_n),
      .walking       (walking),
      .store_valid   (lsu.store_valid),
      .store_ready   (lsu.store_ready),
      .store_paddr   (lsu.store_paddr),
      .store_data    (lsu.store_data),
      .store_mask    (lsu.store_mask),
      .store_uncached(lsu.store_uncached),
      .store_id      (lsu.store_id),
      .store_done    (lsu.store_done),
      .store_done_id (lsu.store_done_id),
      .issue         (pipe_issue && (issue_kind == OP_DRAIN)),
      .rewind        (rewind),
      .rewind_entry  (rewind_entry),
      .rewind_older  (rewind_older),
      .can_issue     (drain_can_issue),
      .issue_entry   (drain_issue),
      .issue_addr    (drain_issue_addr),
      .block         (s1.valid && (s1.kind == OP_DRAIN) && s1_wait && !kill_s1),
      .block_mshr    (lookup_match ? match_id : free_id),
      .refill_valid  (refill_valid_q),
      .refill_mshr   (refill_mshr_q),
      .refill_error  (refill_error_q),
      .complete      (s3_done && (s3.kind == OP_DRAIN)),
      .in_flight     (drains_in_flight),
      .write_slot    (s3.entry[DrainPointerWidth-2:0]),
      .write_data    (drain_write_data),
      .write_mask    (drain_write_mask),
      .io_taken      (request_take && (request_source == REQUEST_IO_STORE)),
      .io_done       (mem.resp_valid && (mem.resp_kind == MEM_WRITE_IO)),
      .io_pending    (io_store_pending),
      .drop          (drain_drop),
      .head_addr     (io_store_addr),
      .head_data     (io_store_data),
      .head_mask     (io_store_mask)
  );

  // walker and head requests, and the reservation
  dgf_dcache_head head (
      .clk              (clk),
      .rst_n            (rst_n),
      .walking          (walking),
      .ptw              (ptw),
      .head_valid       (lsu.head_valid),
      .head_ready       (lsu.head_ready),
      .head_io_load     (lsu.head_io_load),
      .head_amo         (lsu.head_amo),
      .head_word        (lsu.head_word),
      .head_paddr       (lsu.head_paddr),
      .head_size        (lsu.head_size),
      .head_data        (lsu.head_data),
      .head_resp_valid  (lsu.head_resp_valid),
      .head_resp_data   (lsu.head_resp_data),
      .head_resp_error  (lsu.head_resp_error),
      .head_resp_sc_fail(lsu.head_resp_sc_fail),
      .clear_reservation(lsu.clear_reservation),
      .head_can_issue   (head_can_issue),
      .ptw_can_issue    (ptw_can_issue),
      .head_issue_addr  (head_issue_addr),
      .ptw_issue_addr   (ptw_issue_addr),
      .head_writes      (head_writes),
      .ptw_writes       (ptw_writes),
      .issued_head      (pipe_issue && !kill_issue && (issue_kind == OP_HEAD)),
      .issued_ptw       (pipe_issue && !kill_issue && (issue_kind == OP_PTW)),
      .replay_head      (replay_head),
      .replay_ptw       (replay_ptw),
      .wait_head        (s1.valid && (s1.kind == OP_HEAD) && s1_wait && !kill_s1),
      .wait_ptw         (s1.valid && (s1.kind == OP_PTW) && s1_wait && !kill_s1),
      .wait_mshr        (lookup_match ? match_id : free_id),
      .refill_valid     (refill_valid_q),
      .refill_mshr      (refill_mshr_q),
      .refill_error     (refill_error_q),
      .done_head        (s3_done && (s3.kind == OP_HEAD)),
      .done_ptw         (s3_done && (s3.kind == OP_PTW)),
      .s3_set           (set_of(s3.addr)),
      .s3_way           (s3.way),
      .s3_word          (s3_word),
      .head_write_ok    (head_write_ok),
      .ptw_write_ok     (ptw_write_ok),
      .head_write_mask  (head_write_mask),
      .head_write_data  (head_write_data),
      .ptw_write_data   (ptw_write_data),
      .hold_valid       (hold_valid),
      .hold_set         (hold_set),
      .hold_way         (hold_way),
      .victim_taken     (allocate),
      .victim_set       (lookup_set),
      .victim_way       (victim_way),
      .io_load_pending  (io_load_pending),
      .io_load_addr     (io_load_addr),
      .io_load_size     (io_load_size),
      .io_load_taken    (request_take && (request_source == REQUEST_IO_LOAD)),
      .io_load_done     (mem.resp_valid && (mem.resp_kind == MEM_READ_IO)),
      .io_load_error    (mem.resp_error),
      .io_load_line_word(mem.resp_data[io_load_addr[3]*XLEN+:XLEN])
  );

  // a request that leaves the pipe without finishing goes round again
  assign replay_head = (kill_s3 && (s3.kind == OP_HEAD)) ||
      (kill_s2 && s2.valid && (s2.kind == OP_HEAD)) ||
      (s1.valid && (s1.kind == OP_HEAD) && (kill_s1 || !lookup_hit));
  assign replay_ptw = (kill_s3 && (s3.kind == OP_PTW)) ||
      (kill_s2 && s2.valid && (s2.kind == OP_PTW)) ||
      (s1.valid && (s1.kind == OP_PTW) && (kill_s1 || !lookup_hit));

  // dirty bits
  // an install clears nothing, because a dirty victim was cleared by its eviction and no store
  // reaches the way once its miss register has probed it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty_bits <= '0;
    end else begin
      if (evict_dirty_clear) begin
        dirty_bits[evict_set][evict_way] <= 1'b0;
      end
      // a write after the eviction read its row leaves the line dirty
      if (s3_write) begin
        dirty_bits[set_of(s3.addr)][s3.way] <= 1'b1;
      end
    end
  end

  // miss status registers and the refill install
  dgf_dcache_miss miss (
      .clk              (clk),
      .rst_n            (rst_n),
      .allocate         (allocate),
      .allocate_id      (free_id),
      .allocate_line    (lookup_line),
      .allocate_way     (victim_way),
      .allocate_prefetch(lookup_prefetch),
      .load_hit         (lookup_load && lookup_hit),
      .load_hit_set     (lookup_set),
      .load_hit_way     (hit_way),
      .demote           (late_merge),
      .demote_id        (match_id),
      .prefetch         (mshr_prefetch),
      .state            (mshr_state),
      .line             (mshr_line),
      .way              (mshr_way),
      .victim_pointer   (victim_pointer),
      .miss_event       (events.dcache_miss),
      .s1_valid         (s1.valid),
      .s1_set           (set_of(s1.addr)),
      .s2_valid         (s2.valid),
      .s2_set           (set_of(s2.addr)),
      .s3_valid         (s3.valid),
      .s3_set           (set_of(s3.addr)),
      .evict_busy       (evict_busy),
      .evict_set        (evict_set),
      .evict_way        (evict_way),
      .evict_done       (evict_mshr_done),
      .evict_id         (evict_mshr),
      .clean_set        (clean_set),
      .probe_dirty      (probe_dirty),
      .probe_for_mshr   (probe_for_mshr),
      .probe_set        (probe_set),
      .wb_busy          (wb_state != WB_IDLE),
      .wb_line          (wb_line),
      .request_taken    (request_take && (request_source == REQUEST_MSHR)),
      .request_id       (request_mshr),
      .send_ready       (send_ready),
      .evict_pending    (evict_pending),
      .line_response    (line_response),
      .response_id      (mem.resp_id),
      .response_data    (mem.resp_data),
      .response_error   (mem.resp_error),
      .install_active   (install_active),
      .install_error    (install_error),
      .install_phase    (install_phase),
      .install_set      (install_set),
      .install_way      (install_way),
      .install_tag      (install_tag),
      .install_row      (install_row),
      .install_prefetch (install_prefetch),
      .refill_valid     (refill_valid_q),
      .refill_mshr      (refill_mshr_q),
      .refill_error     (refill_error_q)
  );

  assign probe_dirty = dirty_bits[probe_set];
  assign lsu.refill_valid = refill_valid_q;
  assign lsu.refill_mshr = refill_mshr_q;
  assign lsu.refill_error = refill_error_q;

  // eviction into the write-back buffer, and the fence.i clean walk

  dgf_dcache_writeback writeback (
      .clk           (clk),
      .rst_n         (rst_n),
      .evict_pending (evict_pending),
      .mshr_line     (mshr_line),
      .mshr_way      (mshr_way),
      .probe_for_mshr(probe_for_mshr),
      .probe_dirty   (probe_dirty),
      .tag_grant     (tag_owner == TAG_EVICT),
      .tag_rdata     (tag_rdata),
      .row_read      (evict_read),
      .row_data      (way_row),
      .tag_wanted    (evict_tag_wanted),
      .rows_wanted   (evict_rows_wanted),
      .busy          (evict_busy),
      .dirty_clear   (evict_dirty_clear),
      .mshr_done     (evict_mshr_done),
      .mshr_id       (evict_mshr),
      .set           (evict_set),
      .way           (evict_way),
      .row           (evict_row),
      .wb_taken      (request_take && (request_source == REQUEST_WRITEBACK)),
      .wb_acked      (mem.resp_valid && (mem.resp_kind == MEM_WRITE_LINE)),
      .wb_state      (wb_state),
      .wb_line       (wb_line),
      .wb_data       (wb_data),
      .clean_request (fence.dcache_clean_request),
      .clean_done    (fence.dcache_clean_done),
      .clean_set     (clean_set)
  );

  // requests to the l2, one held until taken
  dgf_dcache_request request (
      .clk             (clk),
      .rst_n           (rst_n),
      .wb_pending      (wb_state == WB_PENDING),
      .wb_line         (wb_line),
      .wb_data         (wb_data),
      .send_ready      (send_ready),
      .mshr_line       (mshr_line),
      .io_store_pending(io_store_pending),
      .io_store_addr   (io_store_addr),
      .io_store_data   (io_store_data),
      .io_store_mask   (io_store_mask),
      .io_load_pending (io_load_pending),
      .io_load_addr    (io_load_addr),
      .io_load_size    (io_load_size),
      .prefetch_pending(far_valid),
      .prefetch_line   (far_line),
      .take            (request_take),
      .source          (request_source),
      .mshr            (request_mshr),
      .req_valid       (mem.req_valid),
      .req_ready       (mem.req_ready),
      .req_kind        (mem.req_kind),
      .req_addr        (mem.req_addr),
      .req_id          (mem.req_id),
      .req_size        (mem.req_size),
      .req_mask        (mem.req_mask),
      .req_data        (mem.req_data)
  );

  // bus error of a dropped store
  logic   buserr_valid_q;
  paddr_t buserr_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buserr_valid_q <= 1'b0;
      buserr_addr_q  <= '0;
    end else begin
      buserr_valid_q <= drain_drop;
      buserr_addr_q  <= {io_store_addr[PADDR_W-1:LINE_OFFSET_W], 6'd0};
    end
  end

  assign buserr.valid = buserr_valid_q;
  assign buserr.kind  = BUSERR_STORE_FILL;
  assign buserr.addr  = buserr_addr_q;

  // prefetcher, trained by demand misses and first hits to prefetched lines
  logic train_load;
  logic train_store;
  logic [7:0] dc1_pc_hash;

  always_ff @(posedge clk) begin
    dc1_pc_hash <= lsu.load_pc_hash;
  end

  assign late_merge = lookup_load && !lookup_hit && lookup_match && !match_filling &&
      mshr_prefetch[match_id];
  assign lookup_drain = lookup_pipe && (s1.kind == OP_DRAIN);
  assign train_load = lookup_load && ((!lookup_hit && allocate) || late_merge || first_hit);
  assign train_store = lookup_drain && ((!lookup_hit && allocate) || first_hit);

  dgf_dcache_prefetch prefetch (
      .clk              (clk),
      .rst_n            (rst_n),
      .train_load       (train_load),
      .train_store      (train_store),
      .train_line       (lookup_line),
      .train_pc_hash    (dc1_pc_hash),
      .lookup_demand_hit((lookup_load || lookup_drain) && lookup_hit),
      .lookup_set       (lookup_set),
      .lookup_way       (hit_way),
      .first_hit        (first_hit),
      .install_done     (install_active && (install_phase == 2'd3)),
      .install_prefetch (install_prefetch && !install_error),
      .install_set      (install_set),
      .install_way      (install_way),
      .near_allocated   (allocate && lookup_prefetch),
      .late_merge       (late_merge),
      .near_valid       (near_valid),
      .near_line        (near_line),
      .near_taken       (tag_owner == TAG_PREFETCH),
      .far_valid        (far_valid),
      .far_line         (far_line),
      .far_taken        (request_take && (request_source == REQUEST_PREFETCH))
  );

  logic prefetch_near_q;
  logic prefetch_far_q;
  logic prefetch_useful_q;
  logic prefetch_late_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch_near_q   <= 1'b0;
      prefetch_far_q    <= 1'b0;
      prefetch_useful_q <= 1'b0;
      prefetch_late_q   <= 1'b0;
    end else begin
      prefetch_near_q   <= allocate && lookup_prefetch;
      prefetch_far_q    <= request_take && (request_source == REQUEST_PREFETCH);
      prefetch_useful_q <= first_hit;
      prefetch_late_q   <= late_merge;
    end
  end

  assign events.prefetch_near   = prefetch_near_q;
  assign events.prefetch_far    = prefetch_far_q;
  assign events.prefetch_useful = prefetch_useful_q;
  assign events.prefetch_late   = prefetch_late_q;

endmodule
