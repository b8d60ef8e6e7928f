module dgf_mmu_l2tlb
  import dgf_pkg::*;
  import dgf_mmu_pkg::*;
#(
    parameter int unsigned SETS = 256,
    parameter int unsigned WAYS = 4,
    parameter int unsigned SUPERPAGES = 8,
    localparam int unsigned SetWidth = $clog2(SETS),
    localparam int unsigned WayWidth = $clog2(WAYS),
    localparam int unsigned SuperWidth = $clog2(SUPERPAGES)
) (
    input logic clk,
    input logic rst_n,

    input logic                flush_all,
    input logic                flush_vpn_valid,
    input logic [SetWidth-1:0] flush_set,

    // probe, answered in the next cycle; never in a fill cycle
    input  logic                      probe_valid,
    input  logic       [   VPN_W-1:0] probe_vpn,
    input  logic                      probe_identity,
    input  logic                      probe_machine,
    output logic                      hit,
    output tlb_entry_t                hit_entry,
    output logic                      hit_small,
    output logic       [WayWidth-1:0] hit_way,

    // fill from a walk; a refill of a small page reuses the way it was found in
    input logic                      fill_valid,
    input logic       [   VPN_W-1:0] fill_vpn,
    input logic                      fill_machine,
    input tlb_entry_t                fill_entry,
    input logic                      fill_refresh,
    input logic       [WayWidth-1:0] fill_refresh_way
);

  localparam int unsigned TagWidth = VPN_W - SetWidth;
  localparam int unsigned LfsrWidth = 8;

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    logic                machine;
    tlb_entry_t          entry;
  } way_word_t;

  function automatic logic vpn_matches(logic [VPN_W-1:0] vpn, logic [VPN_W-1:0] entry_vpn,
                                       logic [1:0] level);
    return ((vpn ^ entry_vpn) & ~VPN_W'(level_mask(level))) == '0;
  endfunction

  logic [LfsrWidth-1:0] lfsr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= LfsrWidth'(1);
    end else begin
      lfsr <= {lfsr[LfsrWidth-2:0], lfsr[7] ^ lfsr[5] ^ lfsr[4] ^ lfsr[3]};
    end
  end

  // small pages: one ram per way, valid bits in flops
  logic [SETS-1:0][WAYS-1:0] valid;
  logic [SetWidth-1:0] probe_set;
  logic [SetWidth-1:0] fill_set;
  logic fill_small;
  logic [WAYS-1:0] fill_set_valid;
  logic [WayWidth-1:0] fill_way;

  assign probe_set = probe_vpn[SetWidth-1:0];
  assign fill_set = fill_vpn[SetWidth-1:0];
  assign fill_small = fill_valid && (fill_entry.level == 2'd0) && !fill_entry.split;

  // victim: a free way, else a pseudo-random one
  assign fill_set_valid = valid[fill_set];

  always_comb begin
    fill_way = lfsr[WayWidth-1:0];
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!fill_set_valid[w]) begin
        fill_way = WayWidth'(w);
      end
    end
    if (fill_refresh) begin
      fill_way = fill_refresh_way;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush_all) begin
      valid <= '0;
    end else begin
      if (flush_vpn_valid) begin
        valid[flush_set] <= '0;
      end
      if (fill_small) begin
        valid[fill_set][fill_way] <= 1'b1;
      end
    end
  end

  way_word_t fill_word;
  way_word_t [WAYS-1:0] read_word;

  assign fill_word = '{
          tag: fill_vpn[VPN_W-1:SetWidth],
          machine: fill_machine,
          entry: fill_entry
      };

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic write;

    assign write = fill_small && (fill_way == WayWidth'(w));

    dgf_ram_1p #(
        .DEPTH(SETS),
        .WIDTH($bits(way_word_t))
    ) u_ram (
        .clk  (clk),
        .en   (probe_valid || write),
        .we   (write),
        .addr (write ? fill_set : probe_set),
        .wdata(fill_word),
        .rdata(read_word[w])
    );
  end

  // probe context, one cycle on
  logic [VPN_W-1:0] lookup_vpn;
  logic lookup_identity;
  logic lookup_machine;
  logic [WAYS-1:0] lookup_valid;

  always_ff @(posedge clk) begin
    if (probe_valid) begin
      lookup_vpn      <= probe_vpn;
      lookup_identity <= probe_identity;
      lookup_machine  <= probe_machine;
    end
  end

  // a flush in between drops the probe, so the read valid bits need no update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= '0;
    end else if (probe_valid) begin
      lookup_valid <= valid[probe_set];
    end
  end

  logic [WAYS-1:0] way_hit;

  for (genvar w = 0; w < WAYS; w++) begin : g_compare
    assign way_hit[w] = lookup_valid[w] &&
        (read_word[w].tag == lookup_vpn[VPN_W-1:SetWidth]) &&
        (read_word[w].machine == lookup_machine) &&
        (read_word[w].entry.identity == lookup_identity);
  end

  // superpages and split pieces
  logic [SUPERPAGES-1:0] super_valid;
  logic [SUPERPAGES-1:0][VPN_W-1:0] super_vpn;
  logic [SUPERPAGES-1:0] super_machine;
  tlb_entry_t [SUPERPAGES-1:0] super_entry;
  logic [SUPERPAGES-1:0] super_hit;
  logic [SUPERPAGES-1:0] super_same;
  logic fill_super;
  logic [SuperWidth-1:0] super_victim;

  assign fill_super = fill_valid && !fill_small;

  for (genvar e = 0; e < SUPERPAGES; e++) begin : g_super
    assign super_hit[e] = super_valid[e] && vpn_matches(
        lookup_vpn, super_vpn[e], super_entry[e].level
    ) && (super_machine[e] == lookup_machine) && (super_entry[e].identity == lookup_identity);
    assign super_same[e] = super_valid[e] && vpn_matches(
        fill_vpn, super_vpn[e], super_entry[e].level
    ) && (super_machine[e] == fill_machine) && (super_entry[e].identity == fill_entry.identity);
  end

  // victim: the entry of the same page, else a free one, else a pseudo-random one
  always_comb begin
    super_victim = lfsr[SuperWidth-1:0];
    for (int e = SUPERPAGES - 1; e >= 0; e--) begin
      if (!super_valid[e]) begin
        super_victim = SuperWidth'(e);
      end
    end
    for (int e = SUPERPAGES - 1; e >= 0; e--) begin
      if (super_same[e]) begin
        super_victim = SuperWidth'(e);
      end
    end
  end

  // an sfence.vma by address drops every superpage, and with them the split pieces
  always_ff @(posedge clk) begin
    if (!rst_n || flush_all || flush_vpn_valid) begin
      super_valid <= '0;
    end else if (fill_super) begin
      super_valid[super_victim] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_super) begin
      super_vpn[super_victim]     <= fill_vpn;
      super_machine[super_victim] <= fill_machine;
      super_entry[super_victim]   <= fill_entry;
    end
  end

  // Page tables changed without an sfence.vma can leave two matches, so the first one is taken
  // rather than a mix of both.
  logic [WAYS-1:0] way_first;
  logic [SUPERPAGES-1:0] super_first;

  always_comb begin
    way_first   = '0;
    super_first = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (way_hit[w]) begin
        way_first    = '0;
        way_first[w] = 1'b1;
      end
    end
    for (int e = SUPERPAGES - 1; e >= 0; e--) begin
      if (super_hit[e] && !(|way_hit)) begin
        super_first    = '0;
        super_first[e] = 1'b1;
      end
    end
  end

  always_comb begin
    hit_entry = '0;
    hit_way   = '0;
    for (int w = 0; w < WAYS; w++) begin
      hit_entry = hit_entry | ({$bits(tlb_entry_t) {way_first[w]}} & read_word[w].entry);
      hit_way   = hit_way | ({WayWidth{way_first[w]}} & WayWidth'(w));
    end
    for (int e = 0; e < SUPERPAGES; e++) begin
      hit_entry = hit_entry | ({$bits(tlb_entry_t) {super_first[e]}} & super_entry[e]);
    end
  end

  assign hit       = |way_hit || |super_hit;
  assign hit_small = |way_hit;

endmodule
