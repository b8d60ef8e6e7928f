module dgf_fetch_update
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // competition with p0 for the array read port
    input  logic                                                   any_redirect,
    input  logic                                                   p0_wants,
    input  logic                                                   fetch_ahead,
    output logic                                                   train_grant,
    output lookup_t                                                read_lookup,
    // committed branch records, in order
    input  logic                                                   train_available,
    input  logic                                                   train_quiet,
    output logic                                                   train_read,
    input  logic                                                   record_valid,
    input  logic                                                   record_quiet,
    // the repair state of a record is not trained
    /* verilator lint_off UNUSEDSIGNAL */
    input  record_t                                                record,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                   record_taken,
    input  target_t                                                record_target,
    // decode redirects, which fix the btb
    input  logic                                                   redirect,
    input  logic                                                   redirect_taken,
    input  logic                                                   redirect_call,
    input  logic                                                   redirect_straddle,
    input  target_t                                                redirect_link,
    input  target_t                                                redirect_target,
    // array rows read for the update, and the writes
    input  btb_way_t        [      BTB_WAYS-1:0]                   btb_ways,
    input  bimodal_row_t                                           bimodal_row,
    input  tagged_row_t     [        TABLES-1:0]                   tagged_rows,
    input  indirect_entry_t                                        indirect_entry,
    output logic            [     BTB_SET_W-1:0]                   btb_write_set,
    output logic            [ BIMODAL_SET_W-1:0]                   bimodal_write_set,
    output logic            [        TABLES-1:0][TAGGED_SET_W-1:0] tagged_write_set,
    output logic            [INDIRECT_SET_W-1:0]                   indirect_write_set,
    output logic                                                   btb_write,
    output btb_way_t        [      BTB_WAYS-1:0]                   btb_write_ways,
    output logic                                                   bimodal_write,
    output bimodal_row_t                                           bimodal_write_row,
    output logic            [        TABLES-1:0]                   tagged_write,
    output tagged_row_t     [        TABLES-1:0]                   tagged_write_row,
    output logic                                                   indirect_write,
    output indirect_entry_t                                        indirect_write_entry
);

  localparam int WaitLimit = 3;

  train_t t_item;
  lookup_t write_lookup;
  logic fix_valid;
  logic fix_take;
  logic fix_load;
  logic fix_remove;
  logic fix_call;
  logic fix_straddle;
  target_t fix_link;
  target_t fix_end;
  target_t fix_target;
  logic a_issued;
  logic record_load;
  logic t_valid;
  logic t_writing;
  logic t_free_next;
  train_t w_item;
  logic [1:0] t_wait;
  logic [1:0] replace_way;
  logic btb_write_raw;
  logic bimodal_write_raw;
  logic [TABLES-1:0] tagged_write_raw;
  logic indirect_write_raw;

  // training: a record is read, waits in t for an array read slot, and writes the arrays from w
  // in the cycle after its read. A quiet record is dropped as it is read, so it needs no room in t
  // and can follow any read in the next cycle.
  assign read_lookup = lookup_of(t_item.block, t_item.hist, !t_item.from_decode);
  assign write_lookup = lookup_of(w_item.block, w_item.hist, !w_item.from_decode);
  assign btb_write_set = write_lookup.btb_set;
  assign bimodal_write_set = write_lookup.bimodal_set;
  assign tagged_write_set = write_lookup.tagged_set;
  assign indirect_write_set = write_lookup.indirect_set;
  assign t_free_next = !t_valid || train_grant;
  assign fix_load = fix_valid && !a_issued && t_free_next;
  assign train_read = train_available && !fix_valid && (train_quiet || (!a_issued && t_free_next));
  assign record_load = record_valid && !record_quiet;

  // a waiting fix hurries the item ahead of it, so that jumps missed close together keep their fixes
  // and an item goes first whenever fetch is far ahead, because a lost launch then costs decode
  // nothing while a late item holds its branch record
  assign train_grant = t_valid && !any_redirect &&
      (!p0_wants || fetch_ahead || (t_wait == 2'(WaitLimit)) || t_item.from_decode || fix_valid);

  // a fix still waiting is kept and a newer one dropped, so a run of jumps missed one after
  // another is learned from the front and no jump loses its fix every time round
  assign fix_take = redirect && (!fix_valid || fix_load);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_issued  <= 1'b0;
      t_valid   <= 1'b0;
      t_writing <= 1'b0;
      t_wait    <= '0;
      fix_valid <= 1'b0;
    end else begin
      a_issued  <= train_read && !train_quiet;
      t_writing <= train_grant;
      if (record_load || fix_load) t_valid <= 1'b1;
      else if (train_grant) t_valid <= 1'b0;
      if (!t_valid || train_grant) t_wait <= '0;
      else if (t_wait != 2'(WaitLimit)) t_wait <= t_wait + 1'b1;
      if (fix_take) fix_valid <= 1'b1;
      else if (fix_load) fix_valid <= 1'b0;
    end
  end

  logic t_clk;
  logic w_clk;
  logic fix_clk;

  dgf_clock_gate u_t_gate (
      .clk        (clk),
      .enable     (record_load || fix_load),
      .test_enable(1'b0),
      .gated_clk  (t_clk)
  );

  dgf_clock_gate u_w_gate (
      .clk        (clk),
      .enable     (train_grant),
      .test_enable(1'b0),
      .gated_clk  (w_clk)
  );

  dgf_clock_gate u_fix_gate (
      .clk        (clk),
      .enable     (fix_take),
      .test_enable(1'b0),
      .gated_clk  (fix_clk)
  );

  always_ff @(posedge w_clk) w_item <= t_item;

  always_ff @(posedge t_clk) begin
    if (record_load) begin
      t_item.from_decode <= 1'b0;
      t_item.remove <= 1'b0;
      t_item.block <= record.block;
      t_item.offset <= record.offset;
      t_item.straddle <= record.straddle;
      t_item.kind        <= !record.jalr ? KIND_COND : record.call ? KIND_INDIRECT_CALL :
          record.ret ? KIND_RETURN : KIND_INDIRECT;
      t_item.taken <= record.jalr || record_taken;
      t_item.target <= record_target;
      t_item.hist <= record.hist;
    end else if (fix_load) begin
      t_item.from_decode <= 1'b1;
      t_item.remove      <= fix_remove;
      t_item.block       <= fix_end[TARGET_W-1:OFFSET_W];
      t_item.offset      <= fix_end[OFFSET_W-1:0];
      t_item.straddle    <= fix_straddle;
      t_item.kind        <= fix_call ? KIND_CALL : KIND_JUMP;
      t_item.taken       <= !fix_remove;
      t_item.target      <= fix_target;
      t_item.hist        <= '0;
    end
  end

  // btb fix after a decode redirect. The jump's end is found from the registered link, which keeps
  // the subtraction off the path from decode.
  assign fix_end = fix_link - target_t'({fix_straddle, !fix_straddle});

  always_ff @(posedge fix_clk) begin
    fix_remove   <= !redirect_taken;
    fix_call     <= redirect_call;
    fix_straddle <= redirect_straddle;
    fix_link     <= redirect_link;
    fix_target   <= redirect_target;
  end

  dgf_fetch_train u_train (
      .item                (w_item),
      .lookup              (write_lookup),
      .replace_way         (replace_way),
      .btb_ways            (btb_ways),
      .bimodal_row         (bimodal_row),
      .tagged_rows         (tagged_rows),
      .indirect_entry      (indirect_entry),
      .btb_write           (btb_write_raw),
      .btb_write_ways      (btb_write_ways),
      .bimodal_write       (bimodal_write_raw),
      .bimodal_write_row   (bimodal_write_row),
      .tagged_write        (tagged_write_raw),
      .tagged_write_row    (tagged_write_row),
      .indirect_write      (indirect_write_raw),
      .indirect_write_entry(indirect_write_entry)
  );

  assign btb_write      = t_writing && btb_write_raw;
  assign bimodal_write  = t_writing && bimodal_write_raw;
  assign tagged_write   = {TABLES{t_writing}} & tagged_write_raw;
  assign indirect_write = t_writing && indirect_write_raw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replace_way <= '0;
    end else if (btb_write) begin
      replace_way <= replace_way + 1'b1;
    end
  end

endmodule
