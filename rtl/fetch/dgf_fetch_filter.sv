module dgf_fetch_filter
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  block_t lookup_block,
    output logic   hit,
    input  logic   insert,
    input  logic   remove,
    input  block_t update_block,
    input  logic   update_whole,
    input  logic   clear
);

  localparam int IndexWidth = $clog2(FILTER_ENTRIES);
  localparam int RegionIndexWidth = $clog2(FILTER_REGIONS);

  typedef logic [FILTER_REGION_W-1:0] region_t;
  typedef logic [FILTER_BLOCK_W-1:0] block_in_region_t;
  typedef logic [RegionIndexWidth-1:0] region_index_t;

  // region registers
  logic [FILTER_REGIONS-1:0] region_valid;
  region_t regions[FILTER_REGIONS];
  region_index_t region_recent;
  region_index_t region_victim;
  region_t lookup_region;
  region_t update_region;
  logic [FILTER_REGIONS-1:0] lookup_region_match;
  logic [FILTER_REGIONS-1:0] update_region_match;
  region_index_t write_region;
  logic region_allocate;

  // entries
  logic [FILTER_ENTRIES-1:0] valid;
  region_index_t entry_regions[FILTER_ENTRIES];
  block_in_region_t entry_blocks[FILTER_ENTRIES];
  logic [IndexWidth-1:0] victim;
  logic [FILTER_ENTRIES-1:0] lookup_match;
  logic [FILTER_ENTRIES-1:0] update_match;
  logic [FILTER_ENTRIES-1:0] on_victim_region;
  logic write;

  assign lookup_region = lookup_block[BLOCK_W-1:FILTER_BLOCK_W];
  assign update_region = update_block[BLOCK_W-1:FILTER_BLOCK_W];

  always_comb begin
    for (int r = 0; r < FILTER_REGIONS; r++) begin
      lookup_region_match[r] = region_valid[r] && (regions[r] == lookup_region);
      update_region_match[r] = region_valid[r] && (regions[r] == update_region);
    end
  end

  // an entry matches only through a valid region register, so whole block addresses are compared,
  // except for a removal without the upper bits, which clears every entry with the lower ones
  always_comb begin
    for (int e = 0; e < FILTER_ENTRIES; e++) begin
      lookup_match[e] = valid[e] && lookup_region_match[entry_regions[e]] &&
          (entry_blocks[e] == lookup_block[FILTER_BLOCK_W-1:0]);
      update_match[e] = valid[e] && (update_region_match[entry_regions[e]] || !update_whole) &&
          (entry_blocks[e] == update_block[FILTER_BLOCK_W-1:0]);
      on_victim_region[e] = (entry_regions[e] == region_victim);
    end
  end

  assign hit = |lookup_match;

  // a new region takes a free register, else the one not used last
  always_comb begin
    region_victim = region_recent + 1'b1;
    for (int r = FILTER_REGIONS - 1; r >= 0; r--) begin
      if (!region_valid[r]) region_victim = region_index_t'(r);
    end
    write_region = region_victim;
    for (int r = 0; r < FILTER_REGIONS; r++) begin
      if (update_region_match[r]) write_region = region_index_t'(r);
    end
  end

  assign write = insert && update_whole && !remove && !(|update_match);
  assign region_allocate = write && !(|update_region_match);

  // replacing a region register drops every entry that names it
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid         <= '0;
      victim        <= '0;
      region_valid  <= '0;
      region_recent <= '0;
    end else if (remove) begin
      valid <= valid & ~update_match;
    end else if (write) begin
      if (region_allocate) begin
        valid                       <= valid & ~on_victim_region;
        region_valid[region_victim] <= 1'b1;
      end
      valid[victim] <= 1'b1;
      victim        <= victim + 1'b1;
      region_recent <= write_region;
    end
  end

  // region registers and entries are clocked only when they are written
  for (genvar r = 0; r < FILTER_REGIONS; r++) begin : g_region
    logic region_clk;
    region_t region;

    dgf_clock_gate u_gate (
        .clk        (clk),
        .enable     (region_allocate && (region_victim == region_index_t'(r))),
        .test_enable(1'b0),
        .gated_clk  (region_clk)
    );

    always_ff @(posedge region_clk) region <= update_region;
    assign regions[r] = region;
  end

  for (genvar e = 0; e < FILTER_ENTRIES; e++) begin : g_entry
    logic entry_clk;
    region_index_t entry_region;
    block_in_region_t entry_block;

    dgf_clock_gate u_gate (
        .clk        (clk),
        .enable     (write && (victim == IndexWidth'(e))),
        .test_enable(1'b0),
        .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry_region <= write_region;
      entry_block  <= update_block[FILTER_BLOCK_W-1:0];
    end

    assign entry_regions[e] = entry_region;
    assign entry_blocks[e]  = entry_block;
  end

endmodule
