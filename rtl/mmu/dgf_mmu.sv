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
  localparam int unsigned Sources = 2;
  localparam int unsigned SourceData = 0;
  localparam int unsigned SourceFetch = 1;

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

  // requests to walkers: each tlb has at most one miss out, so two walkers serve both
  logic [Sources-1:0] source_valid;
  logic [Sources-1:0][VPN_W-1:0] source_vpn;
  access_e [Sources-1:0] source_access;
  logic [Sources-1:0] source_dirty;
  priv_e [Sources-1:0] source_priv;
  logic [Sources-1:0] source_ready;

  assign source_valid[SourceData] = dtlb.req_valid;
  assign source_vpn[SourceData] = dtlb.req_vpn;
  assign source_access[SourceData] = dtlb.req_access;
  assign source_dirty[SourceData] = dtlb.req_dirty;
  assign source_priv[SourceData] = dtlb.req_priv;
  assign source_valid[SourceFetch] = itlb.req_valid;
  assign source_vpn[SourceFetch] = itlb.req_vpn;
  assign source_access[SourceFetch] = itlb.req_access;
  assign source_dirty[SourceFetch] = itlb.req_dirty;
  assign source_priv[SourceFetch] = itlb.req_priv;
  assign dtlb.req_ready = source_ready[SourceData];
  assign itlb.req_ready = source_ready[SourceFetch];

  logic [Walkers-1:0] walker_ready;
  logic [Walkers-1:0] walker_take;
  logic [Walkers-1:0] walker_source;
  logic [Walkers-1:0] walker_source_q;

  // the data side takes the first free walker, the fetch side the other free one
  always_comb begin
    walker_take   = '0;
    walker_source = '0;
    source_ready  = '0;
    if (source_valid[SourceData]) begin
      if (walker_ready[0]) begin
        walker_take[0]           = 1'b1;
        walker_source[0]         = 1'(SourceData);
        source_ready[SourceData] = 1'b1;
      end else if (walker_ready[1]) begin
        walker_take[1]           = 1'b1;
        walker_source[1]         = 1'(SourceData);
        source_ready[SourceData] = 1'b1;
      end
    end
    if (source_valid[SourceFetch]) begin
      if (walker_ready[1] && !walker_take[1]) begin
        walker_take[1]            = 1'b1;
        walker_source[1]          = 1'(SourceFetch);
        source_ready[SourceFetch] = 1'b1;
      end else if (walker_ready[0] && !walker_take[0]) begin
        walker_take[0]            = 1'b1;
        walker_source[0]          = 1'(SourceFetch);
        source_ready[SourceFetch] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walker_source_q <= '0;
    end else begin
      for (int w = 0; w < Walkers; w++) begin
        if (walker_take[w]) begin
          walker_source_q[w] <= walker_source[w];
        end
      end
    end
  end

  // walkers
  logic [Walkers-1:0] resp_valid;
  logic [Walkers-1:0][VPN_W-1:0] resp_vpn;
  access_e [Walkers-1:0] resp_access;
  tlb_entry_t [Walkers-1:0] resp_entry;
  logic [Walkers-1:0] resp_page_fault;
  logic [Walkers-1:0] resp_access_fault;

  logic [Walkers-1:0] ptw_valid;
  logic [Walkers-1:0] ptw_ready;
  logic [Walkers-1:0][PADDR_W-1:3] ptw_paddr;
  logic [Walkers-1:0] ptw_update;
  xlen_t [Walkers-1:0] ptw_expected;
  logic [Walkers-1:0][7:0] ptw_set_bits;

  for (genvar w = 0; w < Walkers; w++) begin : g_walker
    logic [$clog2(Sources)-1:0] source;
    assign source = walker_source[w];

    dgf_mmu_walker #(
        .MAIN0_BASE(MAIN0_BASE),
        .MAIN0_SIZE(MAIN0_SIZE),
        .MAIN1_BASE(MAIN1_BASE),
        .MAIN1_SIZE(MAIN1_SIZE)
    ) u_walker (
        .clk              (clk),
        .rst_n            (rst_n),
        .abort            (abort),
        .req_valid        (walker_take[w]),
        .req_ready        (walker_ready[w]),
        .req_vpn          (source_vpn[source]),
        .req_access       (source_access[source]),
        .req_dirty        (source_dirty[source]),
        .req_priv         (source_priv[source]),
        .satp_mode        (csr.satp_mode),
        .satp_ppn         (csr.satp_ppn),
        .sum              (csr.sum),
        .mxr              (csr.mxr),
        .adue             (csr.adue),
        .rules            (rules),
        .resp_valid       (resp_valid[w]),
        .resp_vpn         (resp_vpn[w]),
        .resp_access      (resp_access[w]),
        .resp_entry       (resp_entry[w]),
        .resp_page_fault  (resp_page_fault[w]),
        .resp_access_fault(resp_access_fault[w]),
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

  // responses: a walker answers the tlb that it serves
  logic [Walkers-1:0] to_data;
  logic [Walkers-1:0] to_fetch;

  for (genvar w = 0; w < Walkers; w++) begin : g_route
    assign to_data[w]  = resp_valid[w] && (walker_source_q[w] == 1'(SourceData));
    assign to_fetch[w] = resp_valid[w] && (walker_source_q[w] == 1'(SourceFetch));
  end

  always_comb begin
    dtlb.resp_valid        = |to_data;
    dtlb.resp_vpn          = to_data[1] ? resp_vpn[1] : resp_vpn[0];
    dtlb.resp_access       = to_data[1] ? resp_access[1] : resp_access[0];
    dtlb.resp_entry        = to_data[1] ? resp_entry[1] : resp_entry[0];
    dtlb.resp_page_fault   = to_data[1] ? resp_page_fault[1] : resp_page_fault[0];
    dtlb.resp_access_fault = to_data[1] ? resp_access_fault[1] : resp_access_fault[0];
    itlb.resp_valid        = |to_fetch;
    itlb.resp_vpn          = to_fetch[1] ? resp_vpn[1] : resp_vpn[0];
    itlb.resp_access       = to_fetch[1] ? resp_access[1] : resp_access[0];
    itlb.resp_entry        = to_fetch[1] ? resp_entry[1] : resp_entry[0];
    itlb.resp_page_fault   = to_fetch[1] ? resp_page_fault[1] : resp_page_fault[0];
    itlb.resp_access_fault = to_fetch[1] ? resp_access_fault[1] : resp_access_fault[0];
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
  assign events.l2tlb_miss     = 1'b0;
  assign events.walk           = 1'b0;
  assign events.walk_cache_hit = 1'b0;

endmodule
