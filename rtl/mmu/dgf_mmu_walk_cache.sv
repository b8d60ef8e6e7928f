module dgf_mmu_walk_cache
  import dgf_pkg::*;
  import dgf_mmu_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // lookup: the deepest cached table on the path of a page
    input  logic [VPN_W-1:LEVEL_BITS] lookup_prefix,
    output logic                      lookup_hit,
    output logic [               1:0] lookup_level,
    output logic [        PAGE_W-1:0] lookup_table,

    input logic                      fill_valid,
    input logic [VPN_W-1:LEVEL_BITS] fill_prefix,
    input logic [               1:0] fill_level,
    input logic [        PAGE_W-1:0] fill_table
);

  localparam int unsigned Levels = 3;
  localparam int unsigned PrefixWidth = VPN_W - LEVEL_BITS;

  // vpn bits above the index into a table of this level
  function automatic logic [PrefixWidth-1:0] prefix_mask(logic [1:0] level);
    return ~PrefixWidth'(level_mask(level + 2'd1) >> LEVEL_BITS);
  endfunction

  logic [ENTRIES-1:0] valid;
  logic [ENTRIES-1:0][1:0] level;
  logic [ENTRIES-1:0][PrefixWidth-1:0] prefix;
  logic [ENTRIES-1:0][PAGE_W-1:0] table_page;

  // lookup
  logic [ENTRIES-1:0] match;
  logic [Levels-1:0][ENTRIES-1:0] match_at;
  logic [ENTRIES-1:0] chosen;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_match
    logic [PrefixWidth-1:0] differ;

    assign differ   = (lookup_prefix ^ prefix[e]) & prefix_mask(level[e]);
    assign match[e] = valid[e] && (differ == '0);
    for (genvar l = 0; l < Levels; l++) begin : g_level
      assign match_at[l][e] = match[e] && (level[e] == 2'(l));
    end
  end

  // deepest level first; fills keep one entry per level and prefix
  always_comb begin
    chosen = '0;
    for (int l = Levels - 1; l >= 0; l--) begin
      if (|match_at[l]) begin
        chosen = match_at[l];
      end
    end
  end

  always_comb begin
    lookup_level = '0;
    lookup_table = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      lookup_level = lookup_level | ({2{chosen[e]}} & level[e]);
      lookup_table = lookup_table | ({PAGE_W{chosen[e]}} & table_page[e]);
    end
  end

  assign lookup_hit = |match;

  // fill: the same level and prefix, else a free entry, else entries in turn
  logic [ENTRIES-1:0] same;
  logic [IndexWidth-1:0] next;
  logic [IndexWidth-1:0] victim;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_same
    logic [PrefixWidth-1:0] differ;

    assign differ  = (fill_prefix ^ prefix[e]) & prefix_mask(fill_level);
    assign same[e] = valid[e] && (level[e] == fill_level) && (differ == '0);
  end

  always_comb begin
    victim = next;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid[e]) begin
        victim = IndexWidth'(e);
      end
    end
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (same[e]) begin
        victim = IndexWidth'(e);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid <= '0;
      next  <= '0;
    end else if (fill_valid) begin
      valid[victim] <= 1'b1;
      if (!(|same) && (&valid)) begin
        next <= next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) begin
      level[victim]      <= fill_level;
      prefix[victim]     <= fill_prefix & prefix_mask(fill_level);
      table_page[victim] <= fill_table;
    end
  end

endmodule
