module dgf_mmu_pmp_check
  import dgf_pkg::*;
  import dgf_mmu_pkg::*;
#(
    parameter logic [PADDR_W-1:0] MAIN0_BASE = MAIN0_BASE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN0_SIZE = MAIN0_SIZE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN1_BASE = MAIN1_BASE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN1_SIZE = MAIN1_SIZE_DEFAULT
) (
    input pmp_rule_t [NUM_PMP-1:0] rules,

    // an aligned region of pages: base, and its pages less one as a mask
    input logic [PAGE_W-1:0] base,
    input logic [PAGE_W-1:0] mask,
    input logic              machine,

    output logic r,
    output logic w,
    output logic x,
    output logic io,
    // the whole region has one permission and one memory type
    output logic uniform
);

  localparam logic [BOUND_W-1:0] Main0Low = BOUND_W'(MAIN0_BASE >> PAGE_OFFSET_W);
  localparam logic [BOUND_W-1:0] Main0High = BOUND_W'((MAIN0_BASE + MAIN0_SIZE) >> PAGE_OFFSET_W);
  localparam logic [BOUND_W-1:0] Main1Low = BOUND_W'(MAIN1_BASE >> PAGE_OFFSET_W);
  localparam logic [BOUND_W-1:0] Main1High = BOUND_W'((MAIN1_BASE + MAIN1_SIZE) >> PAGE_OFFSET_W);

  logic [BOUND_W-1:0] low;
  logic [BOUND_W-1:0] last;

  // The region ends below a bound exactly when its last page lies below it, which keeps an adder
  // off the path through the rule compares.
  assign low  = {1'b0, base & ~mask};
  assign last = {1'b0, base | mask};

  // each bound against the region
  logic [NUM_PMP-1:0] low_at_or_above;
  logic [NUM_PMP-1:0] high_at_or_below;

  for (genvar i = 0; i < NUM_PMP; i++) begin : g_bound
    assign low_at_or_above[i]  = low >= rules[i].top;
    assign high_at_or_below[i] = last < rules[i].top;
  end

  // overlap and cover of each rule
  logic [NUM_PMP-1:0] touches;
  logic [NUM_PMP-1:0] covers;

  for (genvar i = 0; i < NUM_PMP; i++) begin : g_rule
    logic above_bottom;
    logic below_bottom;
    logic napot_touch;

    if (i == 0) begin : g_first
      assign above_bottom = 1'b1;
      assign below_bottom = 1'b0;
    end else begin : g_next
      assign above_bottom = low_at_or_above[i-1];
      assign below_bottom = high_at_or_below[i-1];
    end

    assign napot_touch = rules[i].napot_reachable &&
        (((low[PAGE_W-1:0] ^ rules[i].napot_base) & ~(rules[i].napot_mask | mask)) == '0);

    always_comb begin
      case (rules[i].mode)
        PMP_TOR: begin
          touches[i] = rules[i].nonempty && !low_at_or_above[i] && !below_bottom;
          covers[i]  = above_bottom && high_at_or_below[i];
        end
        PMP_NA4, PMP_NAPOT: begin
          touches[i] = napot_touch;
          covers[i]  = napot_touch && ((mask & ~rules[i].napot_mask) == '0);
        end
        default: begin
          touches[i] = 1'b0;
          covers[i]  = 1'b0;
        end
      endcase
    end
  end

  // the lowest rule that touches the region decides
  logic pmp_uniform;

  always_comb begin
    r           = machine;
    w           = machine;
    x           = machine;
    pmp_uniform = 1'b1;
    for (int i = NUM_PMP - 1; i >= 0; i--) begin
      if (touches[i]) begin
        pmp_uniform = covers[i];
        r           = (machine && !rules[i].lock) || rules[i].r;
        w           = (machine && !rules[i].lock) || rules[i].w;
        x           = (machine && !rules[i].lock) || rules[i].x;
      end
    end
  end

  // main memory
  logic main0_covers;
  logic main0_touches;
  logic main1_covers;
  logic main1_touches;

  assign main0_covers = (MAIN0_SIZE != '0) && (low >= Main0Low) && (last < Main0High);
  assign main0_touches = (MAIN0_SIZE != '0) && (low < Main0High) && (last >= Main0Low);
  assign main1_covers = (MAIN1_SIZE != '0) && (low >= Main1Low) && (last < Main1High);
  assign main1_touches = (MAIN1_SIZE != '0) && (low < Main1High) && (last >= Main1Low);

  assign io = !(main0_covers || main1_covers);

  logic memory_uniform;
  assign memory_uniform = main0_covers || main1_covers || (!main0_touches && !main1_touches);
  assign uniform = pmp_uniform && memory_uniform;

endmodule
