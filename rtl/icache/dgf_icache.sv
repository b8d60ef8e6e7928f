module dgf_icache
  import dgf_pkg::*;
  import dgf_icache_pkg::*;
#(
    // the itlb entry carries the i/o attribute, so the ranges are not decoded here
    /* verilator lint_off UNUSEDPARAM */
    parameter logic [PADDR_W-1:0] MAIN0_BASE = MAIN0_BASE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN0_SIZE = MAIN0_SIZE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN1_BASE = MAIN1_BASE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN1_SIZE = MAIN1_SIZE_DEFAULT
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    dgf_ftq_if.icache    ftq,
    dgf_packet_if.icache packet,
    dgf_mem_if.l1        mem,
    dgf_tlb_if.tlb       itlb,
    dgf_csr_if.sink      csr,
    dgf_fence_if.icache  fence,
    dgf_event_if.icache  events
);

  localparam logic [3:0] SatpSv39 = 4'd8;
  localparam logic [3:0] SatpSv48 = 4'd9;
  localparam int unsigned ReplayDepth = 2;
  localparam int LookupCopies = 4;

  // a block waiting in the replay queue
  typedef struct packed {
    vaddr_t   pc;
    ftq_idx_t ftq;
    sources_t wait_on;
    logic     exact;
    logic     fault;
  } replay_t;

  typedef enum logic [2:0] {
    FENCE_IDLE,
    FENCE_DRAIN,
    FENCE_WALK,
    FENCE_DONE,
    FENCE_RELEASE
  } fence_state_e;

  // refill side
  logic miss_valid;
  sources_t miss_wait;
  logic miss_exact;
  logic miss_fault;
  logic demand_allocate;
  sources_t complete;
  sources_t error;
  logic fill_valid;
  set_t fill_set;
  way_t fill_way;
  logic [LINE_BITS-1:0] fill_data;
  logic install_read;
  logic install_write;
  set_t install_set;
  tag_t install_tag;
  way_t install_way;
  logic install_busy;
  logic refill_busy;
  logic allocate_enable;

  // array walk and fence.i
  fence_state_e fence_state;
  logic walking;
  set_t walk_set;
  logic walk_last;
  logic fence_hold;

  // replay queue
  replay_t [ReplayDepth-1:0] queue;
  logic [1:0] queue_count;
  logic head_ready_q;
  // copies of head_ready_q, each steering a share of the lookup address bits
  (* keep *) logic [LookupCopies-1:0] lookup_select_q;
  logic queue_pop;

  // f1
  logic f1_valid;
  logic f1_from_ftq;
  vaddr_t f1_pc;
  set_t f1_set;
  ftq_idx_t f1_ftq;
  logic f1_error;
  logic [VPN_W-1:0] lookup_vpn;
  logic lookup_stale;
  logic arrays_free;
  logic f1_read;
  logic translate;
  logic tlb_hit;
  logic [PPN_W-1:0] tlb_ppn;
  logic tlb_page_fault;
  logic tlb_access_fault;
  logic tlb_io;
  logic f1_fault;
  exc_cause_e f1_cause;
  logic f1_translated;

  // f2
  logic f2_valid;
  logic f2_retry;
  vaddr_t f2_pc;
  set_t f2_set;
  ftq_idx_t f2_ftq;
  logic f2_error;
  logic f2_early_fault;
  exc_cause_e f2_early_cause;
  logic f2_translated;
  logic f2_fault;
  exc_cause_e f2_cause;
  logic f2_tlb_miss;
  logic f2_install;
  tag_t f2_install_tag;
  logic f2_live;
  logic f2_deliver;
  logic f2_push;
  tag_row_t tag_rdata;
  tag_t compare_tag;
  logic [WAYS-1:0] way_hit;
  logic [WAYS-1:0] ram_select;
  logic [WAYS-1:0][HALF_BITS-1:0] data_rdata;
  logic [HALF_BITS-1:0] f2_data;

  // packet register
  logic p_valid;
  vaddr_t p_pc;
  ftq_idx_t p_ftq;
  logic [HALF_BITS-1:0] p_data;
  logic p_fault;
  exc_cause_e p_cause;
  logic p_free;

  // fence.i: drain the refills, walk the tags clear, then answer

  assign fence_hold = (fence_state != FENCE_IDLE);
  assign walk_last  = walking && (walk_set == '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_state <= FENCE_IDLE;
    end else begin
      case (fence_state)
        FENCE_IDLE: begin
          if (fence.icache_invalidate_request) begin
            fence_state <= FENCE_DRAIN;
          end
        end
        FENCE_DRAIN: begin
          if (!fence.icache_invalidate_request) begin
            fence_state <= FENCE_IDLE;
          end else if (!refill_busy) begin
            fence_state <= FENCE_WALK;
          end
        end
        FENCE_WALK: begin
          if (walk_last) begin
            fence_state <= FENCE_DONE;
          end
        end
        FENCE_DONE: fence_state <= FENCE_RELEASE;
        default: begin
          if (!fence.icache_invalidate_request) begin
            fence_state <= FENCE_IDLE;
          end
        end
      endcase
    end
  end

  assign fence.icache_invalidate_done = (fence_state == FENCE_DONE) &&
      fence.icache_invalidate_request;

  // the tag arrays hold the valid bits, so reset and fence.i clear them one set a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking  <= 1'b1;
      walk_set <= '0;
    end else begin
      if (walking) begin
        walk_set <= walk_set + 1'b1;
      end
      if (walk_last) begin
        walking <= 1'b0;
      end else if ((fence_state == FENCE_DRAIN) && fence.icache_invalidate_request &&
                   !refill_busy) begin
        walking <= 1'b1;
      end
    end
  end

  // f1: pick the block, read the arrays, look up the itlb

  // the replay pick uses registered state only, because the redirect arrives late
  assign queue_pop = head_ready_q && !install_busy && !walking && !fence_hold;

  // a redirect is taken unless a replay holds f1, and finds the arrays busy at worst
  assign ftq.ready = (ftq.flush && !queue_pop) ||
      ((queue_count == '0) && !install_busy && !walking && !fence_hold);

  assign f1_from_ftq = ftq.valid && ftq.ready;
  assign f1_valid = f1_from_ftq || queue_pop;
  assign f1_pc = queue_pop ? queue[0].pc : ftq.pc;
  assign f1_ftq = queue_pop ? queue[0].ftq : ftq.ftq;
  assign f1_error = queue_pop && queue[0].fault;
  assign f1_set = f1_pc.addr[LINE_OFFSET_W+:SET_W];

  // The itlb looks up a ready replay head even while the refill or the walk holds it, because
  // the pop itself settles too late for the lookup. A redirect taken in such a cycle was looked
  // up at the wrong address, so its block retries from f2.
  always_comb begin
    lookup_vpn = ftq.pc.addr[VADDR_W-1:PAGE_OFFSET_W];
    for (int c = 0; c < LookupCopies; c++) begin
      for (int b = c; b < VPN_W; b += LookupCopies) begin
        if (lookup_select_q[c]) lookup_vpn[b] = queue[0].pc.addr[PAGE_OFFSET_W+b];
      end
    end
  end
  assign lookup_stale = head_ready_q && !queue_pop;

  // a line written by a response this cycle takes the data arrays from f1
  assign arrays_free = !fill_valid && !install_busy && !walking;
  assign f1_read = f1_valid && arrays_free;

  assign translate = (csr.priv != PRIV_M) &&
      ((csr.satp_mode == SatpSv39) || (csr.satp_mode == SatpSv48));

  // dirty_needed concerns stores only
  /* verilator lint_off PINCONNECTEMPTY */
  // The itlb matches in f1 and reads the winning entry in f2, so the page number and the fault
  // outcome arrive in f2.
  dgf_tlb #(
      .ENTRIES(32),
      .PORTS  (1),
      .SPLIT  (1'b1)
  ) u_itlb (
      .clk          (clk),
      .rst_n        (rst_n),
      .priv         (csr.priv),
      .sum          (csr.sum),
      .mxr          (csr.mxr),
      .satp_mode    (csr.satp_mode),
      .lookup_valid (f1_valid && !lookup_stale && !f1_pc.invalid && !f1_error),
      .lookup_vpn   (lookup_vpn),
      .lookup_access(ACCESS_FETCH),
      .lookup_dirty (1'b0),
      .lookup_reread(1'b0),
      .lookup_oldest(1'b0),
      .hit          (tlb_hit),
      .ppn          (tlb_ppn),
      .page_fault   (tlb_page_fault),
      .access_fault (tlb_access_fault),
      .dirty_needed (),
      .io           (tlb_io),
      .clear_fault  (ftq.flush),
      .fault_taken  (1'b0),
      .miss_launch  (),
      .miss_busy    (),
      .mmu          (itlb)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // faults known in f1; the itlb's own come in f2
  assign f1_fault = !lookup_stale && (f1_error || f1_pc.invalid);
  assign f1_cause = (!f1_error && translate) ? EXC_INSN_PAGE : EXC_INSN_ACCESS;
  assign f1_translated = !lookup_stale && !f1_error && !f1_pc.invalid;

  // tag array: the walk, then tag installs, then f1
  logic tag_enable;
  logic tag_write;
  set_t tag_address;
  tag_row_t tag_wdata;
  logic duplicate;

  assign tag_enable = walking || install_read || install_write || f1_read;
  assign tag_write = walking || install_write;
  assign tag_address = walking ? walk_set : ((install_read || install_write) ? install_set : f1_set);

  // a line that another way already holds is dropped, and its victim way stays invalid
  always_comb begin
    duplicate = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      if (way_hit[w] && (way_t'(w) != install_way)) begin
        duplicate = 1'b1;
      end
    end
    tag_wdata = tag_rdata;
    tag_wdata[install_way] = '{valid: !duplicate, tag: install_tag};
    if (walking) begin
      tag_wdata = '0;
    end
  end

  dgf_ram_1p #(
      .DEPTH(SETS),
      .WIDTH($bits(tag_row_t))
  ) u_tags (
      .clk  (clk),
      .en   (tag_enable),
      .we   (tag_write),
      .addr (tag_address),
      .wdata(tag_wdata),
      .rdata(tag_rdata)
  );

  // data arrays: array k holds the first half of way k and the second half of way k-1, so a
  // refill writes a whole line in one cycle
  for (genvar k = 0; k < WAYS; k++) begin : g_data
    logic first_half;
    logic second_half;
    logic enable;
    logic [ROW_W-1:0] row;
    logic [HALF_BITS-1:0] wdata;

    assign first_half = fill_valid && (fill_way == way_t'(k));
    assign second_half = fill_valid && (fill_way == way_t'(k - 1));
    assign enable = first_half || second_half || f1_read;
    assign row = fill_valid ? {fill_set, second_half} : {f1_set, f1_pc.addr[FETCH_OFFSET_W]};
    assign wdata = second_half ? fill_data[HALF_BITS+:HALF_BITS] : fill_data[HALF_BITS-1:0];

    dgf_ram_1p #(
        .DEPTH(SETS * 2),
        .WIDTH(HALF_BITS)
    ) u_data (
        .clk  (clk),
        .en   (enable),
        .we   (fill_valid),
        .addr (row),
        .wdata(wdata),
        .rdata(data_rdata[k])
    );
  end

  // f2: tag compare, way select, packet or replay

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f2_valid <= 1'b0;
    end else begin
      f2_valid <= f1_valid && !f2_push && !(ftq.flush && queue_pop);
    end
  end

  // wide registers load on gated clocks instead of through hold multiplexers
  logic f2_clk;
  logic packet_clk;

  dgf_clock_gate u_f2_gate (
      .clk        (clk),
      .enable     (f1_valid || install_read),
      .test_enable(1'b0),
      .gated_clk  (f2_clk)
  );

  dgf_clock_gate u_packet_gate (
      .clk        (clk),
      .enable     (f2_deliver),
      .test_enable(1'b0),
      .gated_clk  (packet_clk)
  );

  always_ff @(posedge f2_clk) begin
    f2_retry       <= !arrays_free || lookup_stale;
    f2_pc          <= f1_pc;
    f2_ftq         <= f1_ftq;
    f2_error       <= f1_error;
    f2_early_fault <= f1_fault;
    f2_early_cause <= f1_cause;
    f2_translated  <= f1_translated;
    f2_install     <= install_read;
    f2_install_tag <= install_tag;
  end

  assign f2_tlb_miss = !tlb_hit;
  assign f2_fault = f2_early_fault ||
      (f2_translated && (tlb_page_fault || (tlb_hit && (tlb_access_fault || tlb_io))));
  assign f2_cause = f2_early_fault ? f2_early_cause :
      (tlb_page_fault ? EXC_INSN_PAGE : EXC_INSN_ACCESS);

  assign f2_set = f2_pc.addr[LINE_OFFSET_W+:SET_W];

  // a tag install loads its tag here in its read cycle, when f1 is idle or its block retries,
  // and so borrows the comparators
  assign compare_tag = f2_install ? f2_install_tag : tlb_ppn;

  for (genvar w = 0; w < WAYS; w++) begin : g_compare
    assign way_hit[w] = tag_rdata[w].valid && (tag_rdata[w].tag == compare_tag);
  end

  // way w of the second half sits in array w+1
  assign ram_select = f2_pc.addr[FETCH_OFFSET_W] ? {way_hit[WAYS-2:0], way_hit[WAYS-1]} : way_hit;

  always_comb begin
    f2_data = '0;
    for (int k = 0; k < WAYS; k++) begin
      f2_data = f2_data | ({HALF_BITS{ram_select[k]}} & data_rdata[k]);
    end
  end

  assign f2_live = f2_valid && !ftq.flush;
  assign miss_valid = f2_live && !f2_fault && !f2_retry && !f2_tlb_miss && (way_hit == '0);
  assign p_free = !p_valid || packet.ready;
  assign f2_deliver = f2_live && p_free && (f2_fault || (!f2_retry && !f2_tlb_miss &&
      (way_hit != '0)));
  assign f2_push = f2_live && !f2_deliver;

  assign allocate_enable = !fence_hold && !fence.icache_invalidate_request;

  dgf_icache_refill u_refill (
      .clk(clk),
      .rst_n(rst_n),
      .miss_valid(miss_valid),
      .miss_set(f2_set),
      .miss_tag(compare_tag),
      .miss_row_valid({
        tag_rdata[3].valid, tag_rdata[2].valid, tag_rdata[1].valid, tag_rdata[0].valid
      }),
      .allocate_enable(allocate_enable),
      .miss_wait(miss_wait),
      .miss_exact(miss_exact),
      .miss_fault(miss_fault),
      .demand_allocate(demand_allocate),
      .complete(complete),
      .error(error),
      .fill_valid(fill_valid),
      .fill_set(fill_set),
      .fill_way(fill_way),
      .fill_data(fill_data),
      .install_read(install_read),
      .install_write(install_write),
      .install_set(install_set),
      .install_tag(install_tag),
      .install_way(install_way),
      .install_busy(install_busy),
      .busy(refill_busy),
      .mem(mem)
  );

  // replay queue: a block that cannot leave f2 goes back in front, with the block behind it

  function automatic replay_t settle(replay_t entry);
    replay_t result;
    result = entry;
    if (entry.exact && ((entry.wait_on & error) != '0)) begin
      result.fault = 1'b1;
    end
    result.wait_on = entry.wait_on & ~(complete | error);
    return result;
  endfunction

  replay_t f2_entry;
  replay_t f1_entry;
  replay_t [ReplayDepth-1:0] queue_next;
  logic [1:0] count_next;

  always_comb begin
    f2_entry = '{
        pc: f2_pc,
        ftq: f2_ftq,
        wait_on: miss_valid ? miss_wait : '0,
        exact: miss_valid && miss_exact,
        fault: f2_error || (miss_valid && miss_fault)
    };
    f1_entry = '{pc: f1_pc, ftq: f1_ftq, wait_on: '0, exact: 1'b0, fault: f1_error};
  end

  always_comb begin
    queue_next[0] = settle(queue[0]);
    queue_next[1] = settle(queue[1]);
    count_next    = queue_count;
    if (queue_pop) begin
      queue_next[0] = queue_next[1];
      count_next    = count_next - 1'b1;
    end
    if (f2_push) begin
      if (f1_valid) begin
        queue_next[1] = f1_entry;
        count_next    = count_next + 1'b1;
      end else begin
        queue_next[1] = queue_next[0];
      end
      queue_next[0] = f2_entry;
      count_next    = count_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count <= '0;
      head_ready_q <= 1'b0;
      lookup_select_q <= '0;
    end else if (ftq.flush) begin
      queue_count <= '0;
      head_ready_q <= 1'b0;
      lookup_select_q <= '0;
    end else begin
      queue_count <= count_next;
      head_ready_q <= (count_next != '0) && (queue_next[0].wait_on == '0);
      lookup_select_q <= {LookupCopies{(count_next != '0) && (queue_next[0].wait_on == '0)}};
    end
  end

  always_ff @(posedge clk) begin
    queue <= queue_next;
  end

  // packet register toward decode

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid <= 1'b0;
    end else if (ftq.flush) begin
      p_valid <= 1'b0;
    end else if (f2_deliver) begin
      p_valid <= 1'b1;
    end else if (packet.ready) begin
      p_valid <= 1'b0;
    end
  end

  always_ff @(posedge packet_clk) begin
    p_pc    <= f2_pc;
    p_ftq   <= f2_ftq;
    p_data  <= f2_data;
    p_fault <= f2_fault;
    p_cause <= f2_cause;
  end

  assign packet.valid = p_valid;
  assign packet.pc    = p_pc;
  assign packet.data  = p_data;
  assign packet.ftq   = p_ftq;
  assign packet.fault_valid = p_fault;
  assign packet.fault_cause = p_cause;

  assign packet.halfword_valid = {FETCH_HALFWORDS{1'b1}} << p_pc.addr[FETCH_OFFSET_W-1:1];

  // events

  // a walk counts once when its request first shows, which keeps the event off the lookup path
  logic walk_requested;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_requested <= 1'b0;
    end else begin
      walk_requested <= itlb.req_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.icache_miss <= 1'b0;
      events.itlb_miss   <= 1'b0;
    end else begin
      events.icache_miss <= demand_allocate;
      events.itlb_miss   <= itlb.req_valid && !walk_requested;
    end
  end

endmodule
