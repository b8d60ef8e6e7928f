module dgf_rename_chk
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [RENAME_WIDTH-1:0] macro_valid,
    input logic macro_ready,
    input logic [RENAME_WIDTH-1:0] renamed_valid,
    input renamed_op_t [RENAME_WIDTH-1:0] renamed_op,
    input logic [2:0] renamed_taken,
    input logic busy,
    input logic kill,
    input logic branch_valid,
    input logic branch_mispredict,
    input brtag_t branch_tag,
    input brmask_t live,
    input logic r1_go,
    input logic r2_fire,
    input logic [2:0] r2_int_needs,
    input logic [2:0] r2_fp_needs,
    input logic [7:0] int_count,
    input logic [6:0] fp_count,
    input logic [RENAME_WIDTH-1:0] r2_valid,
    input brmask_t [RENAME_WIDTH-1:0] r2_brmask,
    input logic [RENAME_WIDTH-1:0] out_valid,
    input brmask_t [RENAME_WIDTH-1:0] out_brmask,
    input logic save,
    input brtag_t save_tag
);

  function automatic int ones(logic [RENAME_WIDTH-1:0] bits);
    return $countones(bits);
  endfunction

  // handshakes
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({macro_ready, renamed_valid}))
  else $error("%m: unknown macro.ready or renamed.valid");

  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !macro_ready)
  else $error("%m: group accepted during a reset walk or a recovery");

  assert property (@(posedge clk) disable iff (!rst_n) kill |-> !macro_ready && !r1_go && !r2_fire)
  else $error("%m: rename advanced in a cycle that kills");

  assert property (@(posedge clk) disable iff (!rst_n)
      (renamed_valid & (renamed_valid + 1'b1)) == '0)
  else $error("%m: renamed.valid %b is not a prefix", renamed_valid);

  assert property (@(posedge clk) disable iff (!rst_n) ones(renamed_valid) == ones(out_valid))
  else $error("%m: %0d valid slots for %0d held ops", ones(renamed_valid), ones(out_valid));

  assert property (@(posedge clk) disable iff (!rst_n) int'(renamed_taken) <= ones(renamed_valid))
  else $error("%m: dispatch took %0d of %0d", renamed_taken, ones(renamed_valid));

  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid != '0 && !kill && int'(renamed_taken) < ones(
      out_valid
  ) |=> out_valid != '0)
  else $error("%m: untaken macro-ops were dropped");

  // free lists never pop what they do not hold
  assert property (@(posedge clk) disable iff (!rst_n)
      r2_fire |-> 8'(r2_int_needs) <= int_count && 7'(r2_fp_needs) <= fp_count)
  else $error("%m: free list underflow");

  assert property (@(posedge clk) disable iff (!rst_n)
      int_count <= 8'(INT_FREE_DEPTH + 1) && fp_count <= 7'(FP_FREE_DEPTH))
  else $error("%m: free list count above capacity");

  // checkpoints: a resolving tag is live, and everything still in rename is younger
  assert property (@(posedge clk) disable iff (!rst_n) branch_valid |-> live[branch_tag])
  else $error("%m: branch tag %0d resolved while free", branch_tag);

  for (genvar slot = 0; slot < RENAME_WIDTH; slot++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        branch_valid && branch_mispredict && r2_valid[slot] |-> r2_brmask[slot][branch_tag])
    else $error("%m: R2 op outlives a mispredict it depends on");

    assert property (@(posedge clk) disable iff (!rst_n)
        branch_valid && branch_mispredict && out_valid[slot] |-> out_brmask[slot][branch_tag])
    else $error("%m: output op outlives a mispredict it depends on");

    assert property (@(posedge clk) disable iff (!rst_n)
        renamed_valid[slot] |-> (renamed_op[slot].brmask & ~live) == '0)
    else $error("%m: brmask names a free tag");
  end

  // the checkpoint array has one port, so a save in a mispredict cycle is
  // dropped; it must belong to a branch that the mispredict squashes
  assert property (@(posedge clk) disable iff (!rst_n)
      branch_valid && branch_mispredict && save |=> !live[$past(
      save_tag
  )])
  else $error("%m: checkpoint of a surviving branch dropped");

  // one map port and one ready lookup serve the third sources of a group
  int unsigned thirds;
  always_comb begin
    thirds = 0;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      if (renamed_valid[slot] && renamed_op[slot].m.rs3_valid) thirds++;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) thirds <= 1)
  else $error("%m: %0d third sources leave rename together", $sampled(thirds));

  // distinct destinations leave together
  always_comb begin
    if (rst_n) begin
      for (int first = 0; first < RENAME_WIDTH; first++) begin
        for (int second = first + 1; second < RENAME_WIDTH; second++) begin
          if (renamed_valid[first] && renamed_valid[second] &&
              renamed_op[first].pdst != '0 && renamed_op[first].pdst == renamed_op[second].pdst &&
              renamed_op[first].m.rd_fp == renamed_op[second].m.rd_fp) begin
            assert (renamed_op[first].m.rd_fp && renamed_op[first].m.rd_valid == 1'b0)
            else $error("%m: slots %0d and %0d share p%0d", first, second, renamed_op[first].pdst);
          end
        end
      end
    end
  end

endmodule
