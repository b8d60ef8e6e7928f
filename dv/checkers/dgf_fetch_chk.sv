module dgf_fetch_chk
  import dgf_pkg::*;
  import dgf_fetch_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           ftq_valid,
    input logic                           ftq_ready,
    input vaddr_t                         ftq_pc,
    input ftq_idx_t                       ftq_index,
    input logic                           ftq_flush,
    input logic        [DECODE_WIDTH-1:0] record_valid,
    input logic        [DECODE_WIDTH-1:0] record_ready,
    input logic                           records_full,
    input logic        [     FTQ_IDX_W:0] ftq_used,
    input logic        [     FTQ_IDX_W:0] ftq_head,
    input logic        [     FTQ_IDX_W:0] ftq_send,
    input logic        [     FTQ_IDX_W:0] ftq_tail,
    input logic                           p0_launch,
    input logic                           p0_gated,
    input logic                           btb_read,
    input logic                           train_grant,
    input logic                           p2_taken,
    input logic                           any_redirect,
    input logic                           space_ok,
    input logic                           p1_valid,
    input logic                           p1_gated,
    input logic                           p2_live,
    input ftq_idx_t                       p2_slot,
    input logic                           release_valid,
    input ftq_idx_t                       release_ftq,
    input logic                           release_has_branch,
    input logic        [UBTB_ENTRIES-1:0] ubtb_valid,
    input ubtb_entry_t [UBTB_ENTRIES-1:0] ubtb_entries,
    input logic                           ubtb_redirect,
    input logic                           ubtb_override,
    input logic                           train_data_valid,
    input logic                           train_data_quiet,
    input logic                           train_load,
    input logic                           train_busy
);

  // icache handshake
  property p_ftq_held;
    @(posedge clk) disable iff (!rst_n)
        (ftq_valid && !ftq_ready && !ftq_flush) |=> ftq_flush || (ftq_valid && (ftq_pc == $past(
        ftq_pc
    )) && (ftq_index == $past(
        ftq_index
    )));
  endproperty
  a_ftq_held :
  assert property (p_ftq_held)
  else $error("fetch block changed while the icache held it");

  a_flush_carries_block :
  assert property (@(posedge clk) disable iff (!rst_n) ftq_flush |-> ftq_valid)
  else $error("restart without its first block");

  // queue bounds
  a_ftq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ftq_used <= (FTQ_IDX_W + 1)'(FTQ_DEPTH))
  else $error("fetch-target queue overflow");

  // blocks are sent in order and only once they exist
  a_send_in_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      (FTQ_IDX_W + 1)'(ftq_send - ftq_head) <= (FTQ_IDX_W + 1)'(ftq_tail - ftq_head))
  else $error("fetch-target queue send pointer outside the queue");

  a_record_full :
  assert property (@(posedge clk) disable iff (!rst_n) records_full |-> ((record_ready & record_valid) == '0))
  else $error("branch record taken while the queue is full");

  // a record read for training finds the training stage free, and a settled one never enters it
  a_train_load_free :
  assert property (@(posedge clk) disable iff (!rst_n) train_load |-> !train_busy)
  else $error("branch record loaded over a waiting training item");

  a_train_quiet_skips :
  assert property (@(posedge clk) disable iff (!rst_n)
      (train_data_valid && train_data_quiet) |-> !train_load)
  else $error("settled branch record entered the training stage");

  c_train_quiet :
  cover property (@(posedge clk) disable iff (!rst_n) train_data_valid && train_data_quiet);

  // a gated block reads no predictor array
  a_gated_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) (p0_launch && p0_gated) |-> !btb_read)
  else $error("predictor arrays read for a branch-free block");

  // a taken prediction costs one bubble
  a_taken_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      (p2_taken && space_ok && !train_grant && !any_redirect) |-> p0_launch)
  else $error("taken prediction did not restart p0 in the same cycle");

  a_redirect_launches :
  assert property (@(posedge clk) disable iff (!rst_n) any_redirect |-> p0_launch)
  else $error("redirect did not start p0");

  c_gated :
  cover property (@(posedge clk) disable iff (!rst_n) p0_launch && p0_gated);

  // the filter never hides a branch: a block that decode finds a branch in was not gated
  logic p2_gated;
  logic gated_entry[FTQ_DEPTH];

  always_ff @(posedge clk) begin
    p2_gated <= p1_valid && p1_gated;
    if (p2_live) gated_entry[p2_slot] <= p2_gated;
  end

  a_filter_hides_no_branch :
  assert property (@(posedge clk) disable iff (!rst_n)
      (release_valid && release_has_branch) |-> !gated_entry[release_ftq])
  else $error("a block with a branch was predicted under the branch-free filter");

  // micro-btb: one entry at most for each tag
  logic ubtb_duplicate;

  always_comb begin
    ubtb_duplicate = 1'b0;
    for (int i = 0; i < UBTB_ENTRIES; i++) begin
      for (int j = i + 1; j < UBTB_ENTRIES; j++) begin
        if (ubtb_valid[i] && ubtb_valid[j] && (ubtb_entries[i].tag == ubtb_entries[j].tag)) begin
          ubtb_duplicate = 1'b1;
        end
      end
    end
  end

  a_ubtb_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !ubtb_duplicate)
  else $error("two valid micro-btb entries match one block address");

  c_ubtb_redirect :
  cover property (@(posedge clk) disable iff (!rst_n) ubtb_redirect);

  c_ubtb_override :
  cover property (@(posedge clk) disable iff (!rst_n) ubtb_override);

endmodule
