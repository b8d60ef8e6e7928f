module dgf_mmu
  import dgf_pkg::*;
  import dgf_mmu_pkg::*;
#(
    parameter logic [PADDR_W-1:0] MAIN0_BASE = MAIN0_BASE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN0_SIZE = MAIN0_SIZE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN1_BASE = MAIN1_BASE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN1_SIZE = MAIN1_SIZE_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    dgf_tlb_if.mmu    itlb,
    dgf_tlb_if.mmu    dtlb,
    dgf_ptw_if.walker ptw,
    dgf_csr_if.sink   csr,
    dgf_fence_if.mmu  fence,
    dgf_event_if.mmu  events
);

  localparam int unsigned Walkers = 2;

  // flush of both tlbs, one cycle after the csr write or the sfence
  typedef enum logic [1:0] {
    SFENCE_IDLE,
    SFENCE_FLUSH,
    SFENCE_DONE,
    SFENCE_RELEASE
  } sfence_state_e;

  sfence_state_e sfence_state;
  logic flush_all;
  logic flush_vpn_valid;
  logic [VPN_W-1:0] flush_vpn;
  logic abort;
  logic sfence_start;

  assign sfence_start = (sfence_state == SFENCE_IDLE) && fence.sfence_request;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_all       <= 1'b0;
      flush_vpn_valid <= 1'b0;
    end else begin
      flush_all       <= csr.tlb_flush || (sfence_start && !fence.sfence_vaddr_valid);
      flush_vpn_valid <= !csr.tlb_flush && sfence_start && fence.sfence_vaddr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sfence_start) begin
      flush_vpn <= fence.sfence_vaddr[VADDR_W-1:PAGE_OFFSET_W];
    end
  end

  // the request is held until done, and a new one needs it low for a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sfence_state <= SFENCE_IDLE;
    end else begin
      case (sfence_state)
        SFENCE_IDLE: begin
          if (fence.sfence_request) begin
            sfence_state <= SFENCE_FLUSH;
          end
        end
        SFENCE_FLUSH: sfence_state <= SFENCE_DONE;
        SFENCE_DONE:  sfence_state <= SFENCE_RELEASE;
        default: begin
          if (!fence.sfence_request) begin
            sfence_state <= SFENCE_IDLE;
          end
        end
      endcase
    end
  end

  assign fence.sfence_done = (sfence_state == SFENCE_DONE);

  assign abort = flush_all || flush_vpn_valid;

  assign itlb.flush_all = flush_all;
  assign itlb.flush_vpn_valid = flush_vpn_valid;
  assign itlb.flush_vpn = flush_vpn;
  assign dtlb.flush_all = flush_all;
  assign dtlb.flush_vpn_valid = flush_vpn_valid;
  assign dtlb.flush_vpn = flush_vpn;

  // decoded pmp rules, shared by the walkers
  pmp_rule_t [NUM_PMP-1:0] rules;

  dgf_mmu_pmp_rules u_rules (
      .clk    (clk),
      .pmpcfg (csr.pmpcfg),
      .pmpaddr(csr.pmpaddr),
      .rules  (rules)
  );

  // request slots: two for the dtlb, by request id, and one for the itlb
  localparam int unsigned Slots = 3;
  localparam int unsigned FetchSlot = 2;
  localparam int unsigned WayWidth = 2;
  localparam logic [3:0] SatpSv39 = 4'd8;
  localparam logic [3:0] SatpSv48 = 4'd9;

  typedef enum logic [2:0] {
    SLOT_IDLE,
    SLOT_LOOKUP,
    SLOT_PROBE,
    SLOT_WAIT,
    SLOT_WALK,
    SLOT_DONE
  } slot_state_e;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    access_e access;
    logic             dirty;
    logic             reread;
    priv_e            priv;
    logic             identity;
    logic             machine;
  } request_t;

  typedef struct packed {
    logic              valid;
    logic              walker;
    request_t          request;
    logic              cached;
    logic [1:0]        level;
    logic [PAGE_W-1:0] table_page;
  } launch_t;

  function automatic logic page_allows(logic r, logic w, logic x, logic u, access_e access,
                                       priv_e mode, logic sum_bit, logic mxr_bit);
    logic user_ok;
    user_ok = (mode == PRIV_U) ? u : (!u || (sum_bit && (access != ACCESS_FETCH)));
    case (access)
      ACCESS_FETCH: return x && user_ok;
      ACCESS_LOAD:  return (r || (mxr_bit && x)) && user_ok;
      default:      return w && user_ok;
    endcase
  endfunction

  slot_state_e [Slots-1:0] slot_state;
  request_t [Slots-1:0] slot_request;
  logic [Slots-1:0] slot_counted;
  logic [Slots-1:0] slot_machine;
  logic [Slots-1:0] slot_refresh;
  // waiting for a free walker rather than for a walk of its page
  logic [Slots-1:0] slot_for_walker;
  logic [Slots-1:0][WayWidth-1:0] slot_refresh_way;
  tlb_entry_t [Slots-1:0] slot_entry;
  logic [Slots-1:0] slot_page_fault;
  logic [Slots-1:0] slot_access_fault;
  // older[i][j]: slot i was taken before slot j
  logic [Slots-1:0][Slots-1:0] older;

  for (genvar s = 0; s < Slots; s++) begin : g_machine
    assign slot_machine[s] = slot_request[s].machine;
  end

  // intake
  logic translate;
  logic [Slots-1:0] take;
  request_t data_request;
  request_t fetch_request;
  logic data_slot;

  assign translate = (csr.satp_mode == SatpSv39) || (csr.satp_mode == SatpSv48);
  assign data_slot = dtlb.req_id;

  always_comb begin
    data_request.vpn       = dtlb.req_vpn;
    data_request.access    = dtlb.req_access;
    data_request.dirty     = dtlb.req_dirty;
    data_request.reread    = dtlb.req_reread;
    data_request.priv      = dtlb.req_priv;
    data_request.identity  = (dtlb.req_priv == PRIV_M) || !translate;
    data_request.machine   = (dtlb.req_priv == PRIV_M);
    fetch_request.vpn      = itlb.req_vpn;
    fetch_request.access   = itlb.req_access;
    fetch_request.dirty    = itlb.req_dirty;
    fetch_request.reread   = itlb.req_reread;
    fetch_request.priv     = itlb.req_priv;
    fetch_request.identity = (itlb.req_priv == PRIV_M) || !translate;
    fetch_request.machine  = (itlb.req_priv == PRIV_M);
  end

  assign dtlb.req_ready = rst_n && !abort && (slot_state[data_slot] == SLOT_IDLE);
  assign itlb.req_ready = rst_n && !abort && (slot_state[FetchSlot] == SLOT_IDLE);

  for (genvar s = 0; s < Slots; s++) begin : g_take
    if (s == FetchSlot) begin : g_fetch
      assign take[s] = itlb.req_valid && itlb.req_ready;
    end else begin : g_data
      assign take[s] = dtlb.req_valid && dtlb.req_ready && (data_slot == 1'(s));
    end
  end

  // probe arbitration, oldest first; a fill holds the ram port
  logic [Slots-1:0] wants_probe;
  logic [Slots-1:0] probe_grant;
  logic probe_valid;
  request_t probe_request;
  logic fill_valid;

  for (genvar s = 0; s < Slots; s++) begin : g_wants
    assign wants_probe[s] = (slot_state[s] == SLOT_LOOKUP);
  end

  always_comb begin
    probe_grant = '0;
    for (int s = 0; s < Slots; s++) begin
      logic beaten;
      beaten = 1'b0;
      for (int j = 0; j < Slots; j++) begin
        if (j != s && wants_probe[j] && older[j][s]) begin
          beaten = 1'b1;
        end
      end
      probe_grant[s] = wants_probe[s] && !beaten;
    end
  end

  always_comb begin
    probe_request = '0;
    for (int s = 0; s < Slots; s++) begin
      probe_request = probe_request | ({$bits(request_t) {probe_grant[s]}} & slot_request[s]);
    end
  end

  assign probe_valid = (|wants_probe) && !fill_valid && !abort;

  // probe result, one cycle on
  logic result_valid;
  logic [Slots-1:0] result_slot;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= probe_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_valid) begin
      result_slot <= probe_grant;
    end
  end

  logic l2_hit;
  tlb_entry_t l2_entry;
  logic l2_hit_small;
  logic [WayWidth-1:0] l2_hit_way;
  logic [VPN_W-1:0] fill_vpn;
  logic fill_machine;
  tlb_entry_t fill_entry;
  logic fill_refresh;
  logic [WayWidth-1:0] fill_refresh_way;

  dgf_mmu_l2tlb u_l2tlb (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush_all       (flush_all),
      .flush_vpn_valid (flush_vpn_valid),
      .flush_set       (flush_vpn[7:0]),
      .probe_valid     (probe_valid),
      .probe_vpn       (probe_request.vpn),
      .probe_identity  (probe_request.identity),
      .probe_machine   (probe_request.machine),
      .hit             (l2_hit),
      .hit_entry       (l2_entry),
      .hit_small       (l2_hit_small),
      .hit_way         (l2_hit_way),
      .fill_valid      (fill_valid),
      .fill_vpn        (fill_vpn),
      .fill_machine    (fill_machine),
      .fill_entry      (fill_entry),
      .fill_refresh    (fill_refresh),
      .fill_refresh_way(fill_refresh_way)
  );

  logic [Walkers-1:0] resp_valid;
  logic [Walkers-1:0] resp_ready;
  logic [Walkers-1:0][VPN_W-1:0] resp_vpn;
  tlb_entry_t [Walkers-1:0] resp_entry;
  logic [Walkers-1:0] resp_page_fault;
  logic [Walkers-1:0] resp_access_fault;

  // page-walk cache, looked up with the probe result
  request_t probed;
  logic cache_hit;
  logic [1:0] cache_level;
  logic [PAGE_W-1:0] cache_table;
  logic [Walkers-1:0] cache_fill;
  logic [Walkers-1:0][1:0] cache_fill_level;
  logic [Walkers-1:0][PAGE_W-1:0] cache_fill_table;
  logic cache_fill_walker;

  always_comb begin
    probed = '0;
    for (int s = 0; s < Slots; s++) begin
      probed = probed | ({$bits(request_t) {result_slot[s]}} & slot_request[s]);
    end
  end
  assign cache_fill_walker = !cache_fill[0];

  dgf_mmu_walk_cache u_walk_cache (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (abort),
      .lookup_prefix(probed.vpn[VPN_W-1:LEVEL_BITS]),
      .lookup_hit   (cache_hit),
      .lookup_level (cache_level),
      .lookup_table (cache_table),
      .fill_valid   (|cache_fill),
      .fill_prefix  (resp_vpn[cache_fill_walker][VPN_W-1:LEVEL_BITS]),
      .fill_level   (cache_fill_level[cache_fill_walker]),
      .fill_table   (cache_fill_table[cache_fill_walker])
  );

  // outcome of a probe
  logic page_ok;
  logic dirty_clear;
  logic answer_now;
  logic answer_fault;
  logic same_page;
  logic walk_end;
  logic [Walkers-1:0] walker_idle;
  logic [Walkers-1:0] walker_free;
  logic walk_now;
  logic walk_walker;
  logic l2_miss_event;
  launch_t launch;
  logic walk_start;

  assign page_ok = l2_entry.identity || page_allows(
      l2_entry.r, l2_entry.w, l2_entry.x, l2_entry.u, probed.access, probed.priv, csr.sum, csr.mxr
  );
  assign dirty_clear = !l2_entry.identity && (probed.access == ACCESS_STORE) && !l2_entry.d;
  assign answer_fault = !page_ok || (dirty_clear && !csr.adue);
  assign answer_now = l2_hit && !probed.reread && (answer_fault || !(dirty_clear && probed.dirty));

  always_comb begin
    same_page = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if ((slot_state[s] == SLOT_WALK) && (slot_request[s].vpn == probed.vpn) &&
          (slot_request[s].identity == probed.identity) &&
          (slot_request[s].machine == probed.machine)) begin
        same_page = 1'b1;
      end
    end
  end

  for (genvar w = 0; w < Walkers; w++) begin : g_free
    assign walker_free[w] = walker_idle[w] && !(launch.valid && (launch.walker == 1'(w)));
  end

  // A walk ending in this cycle may fill the page after this probe read the arrays, so the
  // request probes again rather than wait for a walk that will not end again.
  assign walk_now = result_valid && !answer_now && !walk_end && !same_page && (|walker_free);
  assign walk_walker = !walker_free[0];
  assign l2_miss_event = result_valid && !answer_now && !(|(slot_counted & result_slot));

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      launch.valid <= 1'b0;
    end else begin
      launch.valid <= walk_now;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_now) begin
      launch.walker     <= walk_walker;
      launch.request    <= probed;
      launch.cached     <= cache_hit && !probed.identity;
      launch.level      <= cache_level;
      launch.table_page <= cache_table;
    end
  end

  assign walk_start = launch.valid && !abort;

  // walkers
  logic [Walkers-1:0][Slots-1:0] walker_owner;

  logic [Walkers-1:0] ptw_valid;
  logic [Walkers-1:0] ptw_ready;
  logic [Walkers-1:0][PADDR_W-1:3] ptw_paddr;
  logic [Walkers-1:0] ptw_update;
  xlen_t [Walkers-1:0] ptw_expected;
  logic [Walkers-1:0][7:0] ptw_set_bits;

  always_ff @(posedge clk) begin
    if (walk_now) begin
      walker_owner[walk_walker] <= result_slot;
    end
  end

  for (genvar w = 0; w < Walkers; w++) begin : g_walker
    dgf_mmu_walker #(
        .MAIN0_BASE(MAIN0_BASE),
        .MAIN0_SIZE(MAIN0_SIZE),
        .MAIN1_BASE(MAIN1_BASE),
        .MAIN1_SIZE(MAIN1_SIZE)
    ) u_walker (
        .clk              (clk),
        .rst_n            (rst_n),
        .flush            (abort),
        .req_valid        (launch.valid && (launch.walker == 1'(w))),
        .req_ready        (walker_idle[w]),
        .req_vpn          (launch.request.vpn),
        .req_access       (launch.request.access),
        .req_dirty        (launch.request.dirty),
        .req_priv         (launch.request.priv),
        .req_cached       (launch.cached),
        .req_level        (launch.level),
        .req_table        (launch.table_page),
        .satp_mode        (csr.satp_mode),
        .satp_ppn         (csr.satp_ppn),
        .sum              (csr.sum),
        .mxr              (csr.mxr),
        .adue             (csr.adue),
        .rules            (rules),
        .resp_valid       (resp_valid[w]),
        .resp_ready       (resp_ready[w]),
        .resp_vpn         (resp_vpn[w]),
        .resp_entry       (resp_entry[w]),
        .resp_page_fault  (resp_page_fault[w]),
        .resp_access_fault(resp_access_fault[w]),
        .cache_fill       (cache_fill[w]),
        .cache_level      (cache_fill_level[w]),
        .cache_table      (cache_fill_table[w]),
        .ptw_req_valid    (ptw_valid[w]),
        .ptw_req_ready    (ptw_ready[w]),
        .ptw_req_paddr    (ptw_paddr[w]),
        .ptw_req_update   (ptw_update[w]),
        .ptw_req_expected (ptw_expected[w]),
        .ptw_req_set_bits (ptw_set_bits[w]),
        .ptw_resp_valid   (ptw.resp_valid && (ptw.resp_id == 1'(w))),
        .ptw_resp_data    (ptw.resp_data),
        .ptw_resp_error   (ptw.resp_error)
    );
  end

  // walk ends, walker 0 first; each answer goes to its slot and fills the l2 tlb
  logic answer_walker;
  logic [Slots-1:0] answer_slot;
  logic answer_faulted;

  assign resp_ready[0]  = resp_valid[0];
  assign resp_ready[1]  = resp_valid[1] && !resp_valid[0];
  assign walk_end       = |resp_valid;
  assign answer_walker  = !resp_valid[0];
  assign answer_slot    = walker_owner[answer_walker];
  assign answer_faulted = resp_page_fault[answer_walker] || resp_access_fault[answer_walker];

  assign fill_valid     = walk_end && !answer_faulted;
  assign fill_vpn       = resp_vpn[answer_walker];
  assign fill_machine   = |(slot_machine & answer_slot);
  assign fill_entry     = resp_entry[answer_walker];
  assign fill_refresh   = |(slot_refresh & answer_slot);

  always_comb begin
    fill_refresh_way = '0;
    for (int s = 0; s < Slots; s++) begin
      fill_refresh_way = fill_refresh_way | ({WayWidth{answer_slot[s]}} & slot_refresh_way[s]);
    end
  end

  // answers to the tlbs, one per tlb and cycle
  logic [Slots-1:0] slot_sent;
  logic data_pick;

  assign data_pick = (slot_state[0] != SLOT_DONE);

  always_comb begin
    slot_sent = '0;
    slot_sent[{1'b0, data_pick}] = (slot_state[data_pick] == SLOT_DONE) && !abort;
    slot_sent[FetchSlot] = (slot_state[FetchSlot] == SLOT_DONE) && !abort;
  end

  always_comb begin
    dtlb.resp_valid        = slot_sent[0] || slot_sent[1];
    dtlb.resp_id           = data_pick;
    dtlb.resp_vpn          = slot_request[data_pick].vpn;
    dtlb.resp_access       = slot_request[data_pick].access;
    dtlb.resp_entry        = slot_entry[data_pick];
    dtlb.resp_page_fault   = slot_page_fault[{1'b0, data_pick}];
    dtlb.resp_access_fault = slot_access_fault[{1'b0, data_pick}];
    itlb.resp_valid        = slot_sent[FetchSlot];
    itlb.resp_id           = 1'b0;
    itlb.resp_vpn          = slot_request[FetchSlot].vpn;
    itlb.resp_access       = slot_request[FetchSlot].access;
    itlb.resp_entry        = slot_entry[FetchSlot];
    itlb.resp_page_fault   = slot_page_fault[FetchSlot];
    itlb.resp_access_fault = slot_access_fault[FetchSlot];
  end

  // slot states
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      for (int s = 0; s < Slots; s++) begin
        slot_state[s] <= SLOT_IDLE;
      end
    end else begin
      for (int s = 0; s < Slots; s++) begin
        case (slot_state[s])
          SLOT_IDLE: begin
            if (take[s]) begin
              slot_state[s] <= SLOT_LOOKUP;
            end
          end
          SLOT_LOOKUP: begin
            if (probe_valid && probe_grant[s]) begin
              slot_state[s] <= SLOT_PROBE;
            end
          end
          SLOT_PROBE: begin
            if (result_valid && result_slot[s]) begin
              if (answer_now) begin
                slot_state[s] <= SLOT_DONE;
              end else if (walk_end) begin
                slot_state[s] <= SLOT_LOOKUP;
              end else if (walk_now) begin
                slot_state[s] <= SLOT_WALK;
              end else begin
                slot_state[s] <= SLOT_WAIT;
              end
            end
          end
          SLOT_WAIT: begin
            if (walk_end || (slot_for_walker[s] && (|walker_free))) begin
              slot_state[s] <= SLOT_LOOKUP;
            end
          end
          SLOT_WALK: begin
            if (walk_end && answer_slot[s]) begin
              slot_state[s] <= SLOT_DONE;
            end
          end
          SLOT_DONE: begin
            if (slot_sent[s]) begin
              slot_state[s] <= SLOT_IDLE;
            end
          end
          default: begin
            slot_state[s] <= SLOT_IDLE;
          end
        endcase
      end
    end
  end

  // slot contents
  always_ff @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      if (take[s]) begin
        slot_request[s] <= (s == FetchSlot) ? fetch_request : data_request;
        slot_counted[s] <= 1'b0;
        slot_refresh[s] <= 1'b0;
      end
      if (result_valid && result_slot[s]) begin
        slot_counted[s]      <= slot_counted[s] || !answer_now;
        slot_refresh[s]      <= l2_hit && l2_hit_small;
        slot_for_walker[s]   <= !same_page;
        slot_refresh_way[s]  <= l2_hit_way;
        slot_entry[s]        <= l2_entry;
        slot_page_fault[s]   <= answer_fault;
        slot_access_fault[s] <= 1'b0;
      end
      if (walk_end && (slot_state[s] == SLOT_WALK) && answer_slot[s]) begin
        slot_entry[s]        <= resp_entry[answer_walker];
        slot_page_fault[s]   <= resp_page_fault[answer_walker];
        slot_access_fault[s] <= resp_access_fault[answer_walker];
      end
    end
  end

  // ages; a data and a fetch request taken together count the fetch as older
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
    end else begin
      for (int i = 0; i < Slots; i++) begin
        for (int j = 0; j < Slots; j++) begin
          if (i == j) begin
            older[i][j] <= 1'b0;
          end else if (take[i] && take[j]) begin
            older[i][j] <= (i == FetchSlot);
          end else if (take[i]) begin
            older[i][j] <= 1'b0;
          end else if (take[j]) begin
            older[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  // page-table port, alternating when both walkers ask; a request waiting for ready keeps its grant
  logic ptw_last;
  logic ptw_waiting;
  logic ptw_held;
  logic ptw_grant;

  assign ptw_grant = ptw_waiting ? ptw_held : (ptw_valid[1] && (!ptw_valid[0] || !ptw_last));
  assign ptw_ready[0] = ptw.req_ready && !ptw_grant;
  assign ptw_ready[1] = ptw.req_ready && ptw_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptw_last    <= 1'b0;
      ptw_waiting <= 1'b0;
      ptw_held    <= 1'b0;
    end else begin
      ptw_waiting <= ptw.req_valid && !ptw.req_ready;
      ptw_held    <= ptw_grant;
      if (ptw.req_valid && ptw.req_ready) begin
        ptw_last <= ptw_grant;
      end
    end
  end

  assign ptw.req_valid = |ptw_valid;
  assign ptw.req_id = ptw_grant;
  assign ptw.req_paddr = ptw_paddr[ptw_grant];
  assign ptw.req_update = ptw_update[ptw_grant];
  assign ptw.req_expected = ptw_expected[ptw_grant];
  assign ptw.req_set_bits = ptw_set_bits[ptw_grant];

  // translation events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events.l2tlb_miss     <= 1'b0;
      events.walk           <= 1'b0;
      events.walk_cache_hit <= 1'b0;
    end else begin
      events.l2tlb_miss     <= l2_miss_event;
      events.walk           <= walk_start;
      events.walk_cache_hit <= walk_start && launch.cached;
    end
  end

endmodule
