module dgf_fetch_filter
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    // the filter keeps partial tags of block addresses
    /* verilator lint_off UNUSEDSIGNAL */
    input  block_t lookup_block,
    output logic   hit,
    input  logic   insert,
    input  logic   remove,
    input  block_t update_block,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   clear
);

  localparam int IndexWidth = $clog2(FILTER_ENTRIES);

  logic [FILTER_ENTRIES-1:0] valid;
  logic [FILTER_TAG_W-1:0] tags[FILTER_ENTRIES];
  logic [IndexWidth-1:0] victim;
  logic [FILTER_ENTRIES-1:0] lookup_match;
  logic [FILTER_ENTRIES-1:0] update_match;

  always_comb begin
    for (int e = 0; e < FILTER_ENTRIES; e++) begin
      lookup_match[e] = valid[e] && (tags[e] == lookup_block[FILTER_TAG_W-1:0]);
      update_match[e] = valid[e] && (tags[e] == update_block[FILTER_TAG_W-1:0]);
    end
  end

  assign hit = |lookup_match;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid  <= '0;
      victim <= '0;
    end else if (remove) begin
      valid <= valid & ~update_match;
    end else if (insert && !(|update_match)) begin
      valid[victim] <= 1'b1;
      victim        <= victim + 1'b1;
    end
  end

  // each tag is clocked only when it is replaced
  for (genvar e = 0; e < FILTER_ENTRIES; e++) begin : g_tag
    logic tag_clk;
    logic [FILTER_TAG_W-1:0] tag;

    dgf_clock_gate u_gate (
        .clk        (clk),
        .enable     (insert && !remove && !(|update_match) && (victim == IndexWidth'(e))),
        .test_enable(1'b0),
        .gated_clk  (tag_clk)
    );

    always_ff @(posedge tag_clk) tag <= update_block[FILTER_TAG_W-1:0];
    assign tags[e] = tag;
  end

endmodule
