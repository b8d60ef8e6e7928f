module dgf_mmu_pmp_rules
  import dgf_pkg::*;
  import dgf_mmu_pkg::*;
(
    input  logic                          clk,
    input  logic      [NUM_PMP-1:0][ 7:0] pmpcfg,
    input  logic      [NUM_PMP-1:0][53:0] pmpaddr,
    output pmp_rule_t [NUM_PMP-1:0]       rules
);

  localparam int unsigned GrainOnes = 9;
  localparam int unsigned PageShift = 10;
  localparam int unsigned PmpAddrW = 54;

  pmp_rule_t [NUM_PMP-1:0] decoded;

  for (genvar i = 0; i < NUM_PMP; i++) begin : g_rule
    logic [PmpAddrW-1:0] grain;
    logic [PmpAddrW-1:0] trailing;
    logic [PmpAddrW-PageShift-1:0] page_mask;
    logic [PmpAddrW-PageShift-1:0] page_base;
    logic [BOUND_W-1:0] bottom;

    // napot: ones below the first clear bit, at least one page
    assign grain = pmpaddr[i] | PmpAddrW'({GrainOnes{1'b1}});
    assign trailing[0] = 1'b1;
    for (genvar b = 1; b < PmpAddrW; b++) begin : g_trailing
      assign trailing[b] = trailing[b-1] && grain[b-1];
    end
    assign page_mask = trailing[PmpAddrW-1:PageShift];
    assign page_base = grain[PmpAddrW-1:PageShift] & ~page_mask;

    // tor bounds in pages, clamped just above the physical space
    assign decoded[i].top = (|pmpaddr[i][PmpAddrW-1:PAGE_W+PageShift]) ?
        BOUND_W'(1) << PAGE_W : {1'b0, pmpaddr[i][PAGE_W+PageShift-1:PageShift]};
    if (i == 0) begin : g_first
      assign bottom = '0;
    end else begin : g_next
      assign bottom = (|pmpaddr[i-1][PmpAddrW-1:PAGE_W+PageShift]) ?
          BOUND_W'(1) << PAGE_W : {1'b0, pmpaddr[i-1][PAGE_W+PageShift-1:PageShift]};
    end

    assign decoded[i].mode = pmp_mode_e'(pmpcfg[i][4:3]);
    assign decoded[i].lock = pmpcfg[i][7];
    assign decoded[i].r = pmpcfg[i][0];
    assign decoded[i].w = pmpcfg[i][1];
    assign decoded[i].x = pmpcfg[i][2];
    assign decoded[i].nonempty = bottom < decoded[i].top;
    assign decoded[i].napot_base = page_base[PAGE_W-1:0];
    assign decoded[i].napot_mask = page_mask[PAGE_W-1:0];
    assign decoded[i].napot_reachable = (page_base[PmpAddrW-PageShift-1:PAGE_W] &
                                         ~page_mask[PmpAddrW-PageShift-1:PAGE_W]) == '0;
  end

  // every change is followed by a tlb flush, which aborts walks that saw the old rules
  always_ff @(posedge clk) begin
    rules <= decoded;
  end

endmodule
