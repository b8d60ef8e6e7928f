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
  logic s1_valid;
  pipe_kind_e s1_kind;
  line_addr_t s1_line;
  logic s2_valid;
  dc_way_t s2_way;
  logic [DcSetWidth+DcRowWidth-1:0] s2_row_addr;
  logic s3_valid;
  pipe_kind_e s3_kind;
  logic s3_writes;
  dc_way_t s3_way;
  logic [DcSetWidth+DcRowWidth-1:0] s3_row_addr;
  logic [DrainPointerWidth-2:0] s3_slot;
  dc_set_t s2_set;
  dc_set_t s3_set;
  logic kill_s1;
  logic kill_issue;
  logic s1_wait;
  logic s2_bypass;
  logic rewind;
  drain_pointer_t rewind_entry;
  logic rewind_older;
  logic drains_in_flight;
  xlen_t s3_word;
  logic s3_write;
  logic s3_done;
  dc_row_t s3_merged_row;

  // load pipe and data ports
  logic dc1_valid;
  logic evict_read;
  dc_row_t way_row;

  // tag port and lookup
  tag_owner_e tag_owner;
  tag_owner_e tag_owner_q;
  pipe_kind_e issue_kind;
  word_addr_t issue_addr;
  logic pipe_issue;
  dc_set_t lookup_set;
  dc_tag_t near_tag;
  logic lookup_load;
  logic lookup_pipe;
  logic lookup_prefetch;
  line_addr_t lookup_line;
  logic lookup_hit;
  dc_way_t hit_way;
  logic lookup_match;
  mshr_id_t match_id;
  logic match_filling;
  mshr_id_t free_id;
  logic allocate;
  dc_way_t victim_way;
  dc_way_t victim_pointer;

  // prefetcher
  logic near_valid;
  line_addr_t near_line;
  logic far_valid;
  line_addr_t far_line;
  logic late_merge;
  logic first_hit;
  logic lookup_drain;

  // tag port arbitration and the valid-bit walk after reset
  dgf_dcache_tag_port tag_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .load_valid      (lsu.load_valid),
      .load_set        (lsu.load_index[PAGE_OFFSET_W-1:LINE_OFFSET_W]),
      .head_can_issue  (head_can_issue),
      .ptw_can_issue   (ptw_can_issue),
      .drain_can_issue (drain_can_issue),
      .head_issue_addr (head_issue_addr),
      .ptw_issue_addr  (ptw_issue_addr),
      .drain_issue_addr(drain_issue_addr),
      .issue_kind      (issue_kind),
      .issue_addr      (issue_addr),
      .install_active  (install_active),
      .install_phase   (install_phase),
      .install_error   (install_error),
      .install_set     (install_set),
      .install_way     (install_way),
      .install_tag     (install_tag),
      .evict_wanted    (evict_tag_wanted),
      .evict_set       (evict_set),
      .near_valid      (near_valid),
      .near_line       (near_line),
      .tag_en          (tag_en),
      .tag_we          (tag_we),
      .tag_addr        (tag_addr),
      .tag_wdata       (tag_wdata),
      .tag_rdata       (tag_rdata),
      .walking         (walking),
      .owner           (tag_owner),
      .owner_q         (tag_owner_q),
      .lookup_set      (lookup_set),
      .near_tag        (near_tag)
  );

  assign pipe_issue = (tag_owner == TAG_PIPE);

  // tag compare, miss register match and allocation
  dgf_dcache_lookup lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .owner_q        (tag_owner_q),
      .load_valid     (dc1_valid),
      .load_kill      (lsu.load_kill),
      .load_tag       (lsu.load_ptag),
      .pipe_valid     (s1_valid),
      .pipe_tag       (s1_line[PADDR_W-1:PAGE_OFFSET_W]),
      .near_tag       (near_tag),
      .set            (lookup_set),
      .tag_rdata      (tag_rdata),
      .dirty          (dirty_bits[lookup_set]),
      .lookup_load    (lookup_load),
      .lookup_pipe    (lookup_pipe),
      .lookup_prefetch(lookup_prefetch),
      .lookup_line    (lookup_line),
      .mshr_state     (mshr_state),
      .mshr_line      (mshr_line),
      .mshr_way       (mshr_way),
      .mshr_prefetch  (mshr_prefetch),
      .hold_valid     (hold_valid),
      .hold_set       (hold_set),
      .hold_way       (hold_way),
      .evict_busy     (evict_busy),
      .evict_set      (evict_set),
      .evict_way      (evict_way),
      .victim_pointer (victim_pointer),
      .lookup_hit     (lookup_hit),
      .hit_way        (hit_way),
      .lookup_match   (lookup_match),
      .match_id       (match_id),
      .match_filling  (match_filling),
      .free_id        (free_id),
      .allocate       (allocate),
      .victim_way     (victim_way)
  );

  // store and atomic pipe
  dgf_dcache_pipe pipe (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue           (pipe_issue),
      .issue_kind      (issue_kind),
      .issue_addr      (issue_addr),
      .issue_entry     (drain_issue),
      .head_writes     (head_writes),
      .ptw_writes      (ptw_writes),
      .kill_issue      (kill_issue),
      .lookup_pipe     (lookup_pipe),
      .lookup_hit      (lookup_hit),
      .hit_way         (hit_way),
      .lookup_match    (lookup_match),
      .match_filling   (match_filling),
      .allocate        (allocate),
      .s1_valid        (s1_valid),
      .s1_kind         (s1_kind),
      .s1_line         (s1_line),
      .kill_s1         (kill_s1),
      .s1_wait         (s1_wait),
      .rewind          (rewind),
      .rewind_entry    (rewind_entry),
      .rewind_older    (rewind_older),
      .replay_head     (replay_head),
      .replay_ptw      (replay_ptw),
      .drains_in_flight(drains_in_flight),
      .install_writes  (install_writes),
      .install_way     (install_way),
      .s2_valid        (s2_valid),
      .s2_bypass       (s2_bypass),
      .s2_way          (s2_way),
      .s2_row_addr     (s2_row_addr),
      .s3_valid        (s3_valid),
      .s3_kind         (s3_kind),
      .s3_writes       (s3_writes),
      .s3_way          (s3_way),
      .s3_row_addr     (s3_row_addr),
      .s3_slot         (s3_slot),
      .way_row         (way_row),
      .drain_write_mask(drain_write_mask),
      .drain_write_data(drain_write_data),
      .head_write_ok   (head_write_ok),
      .head_write_mask (head_write_mask),
      .head_write_data (head_write_data),
      .ptw_write_ok    (ptw_write_ok),
      .ptw_write_data  (ptw_write_data),
      .s3_word         (s3_word),
      .s3_write        (s3_write),
      .s3_done         (s3_done),
      .s3_merged_row   (s3_merged_row)
  );

  assign s2_set = s2_row_addr[DcSetWidth+DcRowWidth-1:DcRowWidth];
  assign s3_set = s3_row_addr[DcSetWidth+DcRowWidth-1:DcRowWidth];

  // load pipe and the data ports
  dgf_dcache_load load_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .load_valid       (lsu.load_valid),
      .load_index       (lsu.load_index[PAGE_OFFSET_W-1:3]),
      .load_kill        (lsu.load_kill),
      .tag_granted      (tag_owner == TAG_LOAD),
      .dc1_valid        (dc1_valid),
      .load_hit         (lsu.load_hit),
      .load_miss        (lsu.load_miss),
      .load_nack        (lsu.load_nack),
      .load_mshr        (lsu.load_mshr),
      .load_data        (lsu.load_data),
      .lookup_hit       (lookup_hit),
      .hit_way          (hit_way),
      .lookup_match     (lookup_match),
      .match_filling    (match_filling),
      .match_id         (match_id),
      .allocate         (allocate),
      .free_id          (free_id),
      .install_writes   (install_writes),
      .install_set      (install_set),
      .install_way      (install_way),
      .install_phase    (install_phase),
      .install_row      (install_row),
      .s2_valid         (s2_valid),
      .s2_bypass        (s2_bypass),
      .s2_way           (s2_way),
      .s2_row_addr      (s2_row_addr),
      .s3_valid         (s3_valid),
      .s3_writes        (s3_writes),
      .s3_way           (s3_way),
      .s3_row_addr      (s3_row_addr),
      .s3_write         (s3_write),
      .s3_merged_row    (s3_merged_row),
      .evict_rows_wanted(evict_rows_wanted),
      .evict_set        (evict_set),
      .evict_way        (evict_way),
      .evict_row        (evict_row),
      .evict_read       (evict_read),
      .way_row          (way_row),
      .data_en          (data_en),
      .data_we          (data_we),
      .data_addr        (data_addr),
      .data_wdata       (data_wdata),
      .data_rdata       (data_rdata)
  );

  // store drain queue
  logic drain_drop;
  logic io_store_pending;
  word_addr_t io_store_addr;
  xlen_t io_store_data;
  logic [7:0] io_store_mask;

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
      .block         (s1_valid && (s1_kind == OP_DRAIN) && s1_wait && !kill_s1),
      .block_mshr    (lookup_match ? match_id : free_id),
      .refill_valid  (refill_valid_q),
      .refill_mshr   (refill_mshr_q),
      .refill_error  (refill_error_q),
      .complete      (s3_done && (s3_kind == OP_DRAIN)),
      .in_flight     (drains_in_flight),
      .write_slot    (s3_slot),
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
      .wait_head        (s1_valid && (s1_kind == OP_HEAD) && s1_wait && !kill_s1),
      .wait_ptw         (s1_valid && (s1_kind == OP_PTW) && s1_wait && !kill_s1),
      .wait_mshr        (lookup_match ? match_id : free_id),
      .refill_valid     (refill_valid_q),
      .refill_mshr      (refill_mshr_q),
      .refill_error     (refill_error_q),
      .done_head        (s3_done && (s3_kind == OP_HEAD)),
      .done_ptw         (s3_done && (s3_kind == OP_PTW)),
      .s3_set           (s3_set),
      .s3_way           (s3_way),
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
        dirty_bits[s3_set][s3_way] <= 1'b1;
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
      .s1_valid         (s1_valid),
      .s1_set           (s1_line[PAGE_OFFSET_W-1:LINE_OFFSET_W]),
      .s2_valid         (s2_valid),
      .s2_set           (s2_set),
      .s3_valid         (s3_valid),
      .s3_set           (s3_set),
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
  assign lookup_drain = lookup_pipe && (s1_kind == OP_DRAIN);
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
