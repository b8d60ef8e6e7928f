module dgf_fetch_arrays
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   clear,
    input  logic            [ BIMODAL_SET_W-1:0]                   clear_index,
    input  logic                                                   btb_read,
    input  logic                                                   tage_read,
    input  logic                                                   indirect_read,
    // tags are compared by the reader
    /* verilator lint_off UNUSEDSIGNAL */
    input  lookup_t                                                read_lookup,
    /* verilator lint_on UNUSEDSIGNAL */
    output btb_way_t        [      BTB_WAYS-1:0]                   btb_ways,
    output bimodal_row_t                                           bimodal_row,
    output tagged_row_t     [        TABLES-1:0]                   tagged_rows,
    output indirect_entry_t                                        indirect_entry,
    input  logic                                                   btb_write,
    input  logic            [     BTB_SET_W-1:0]                   btb_write_set,
    input  btb_way_t        [      BTB_WAYS-1:0]                   btb_write_ways,
    input  logic                                                   bimodal_write,
    input  logic            [ BIMODAL_SET_W-1:0]                   bimodal_write_set,
    input  bimodal_row_t                                           bimodal_write_row,
    input  logic            [        TABLES-1:0]                   tagged_write,
    input  logic            [        TABLES-1:0][TAGGED_SET_W-1:0] tagged_write_set,
    input  tagged_row_t     [        TABLES-1:0]                   tagged_write_row,
    input  logic                                                   indirect_write,
    input  logic            [INDIRECT_SET_W-1:0]                   indirect_write_set,
    input  indirect_entry_t                                        indirect_write_entry
);

  // the reset walk leaves every counter weakly not taken and every entry invalid
  localparam bimodal_row_t WeakBimodal = {SLOTS{2'b01}};

  // btb
  dgf_ram_1r1w #(
      .DEPTH(BTB_SETS),
      .WIDTH(BTB_WAYS * BTB_WAY_W)
  ) u_btb (
      .clk       (clk),
      .read_en   (btb_read),
      .read_addr (read_lookup.btb_set),
      .read_data (btb_ways),
      .write_en  (clear || btb_write),
      .write_addr(clear ? clear_index[BTB_SET_W-1:0] : btb_write_set),
      .write_data(clear ? '0 : btb_write_ways)
  );

  // bimodal base
  dgf_ram_1r1w #(
      .DEPTH(BIMODAL_SETS),
      .WIDTH($bits(bimodal_row_t))
  ) u_bimodal (
      .clk       (clk),
      .read_en   (tage_read),
      .read_addr (read_lookup.bimodal_set),
      .read_data (bimodal_row),
      .write_en  (clear || bimodal_write),
      .write_addr(clear ? clear_index : bimodal_write_set),
      .write_data(clear ? WeakBimodal : bimodal_write_row)
  );

  // tagged tables
  for (genvar t = 0; t < TABLES; t++) begin : g_tagged
    dgf_ram_1r1w #(
        .DEPTH(TAGGED_SETS),
        .WIDTH($bits(tagged_row_t))
    ) u_tagged (
        .clk       (clk),
        .read_en   (tage_read),
        .read_addr (read_lookup.tagged_set[t]),
        .read_data (tagged_rows[t]),
        .write_en  (clear || tagged_write[t]),
        .write_addr(clear ? clear_index[TAGGED_SET_W-1:0] : tagged_write_set[t]),
        .write_data(clear ? '0 : tagged_write_row[t])
    );
  end

  // indirect targets
  dgf_ram_1r1w #(
      .DEPTH(INDIRECT_SETS),
      .WIDTH($bits(indirect_entry_t))
  ) u_indirect (
      .clk       (clk),
      .read_en   (indirect_read),
      .read_addr (read_lookup.indirect_set),
      .read_data (indirect_entry),
      .write_en  (clear || indirect_write),
      .write_addr(clear ? clear_index[INDIRECT_SET_W-1:0] : indirect_write_set),
      .write_data(clear ? '0 : indirect_write_entry)
  );

endmodule
