module dgf_rename
  import dgf_pkg::*;
  import dgf_rename_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dgf_macro_if.sink     macro,
    dgf_renamed_if.source renamed,
    dgf_ready_if.sink     ready,
    dgf_commit_if.sink    commit,
    dgf_branch_if.sink    branch,
    dgf_flush_if.sink     flush
);

  // pipeline registers; payloads sit behind clock gates and only the
  // branch masks update while a stage holds
  logic [Width-1:0] r1_done;
  logic [Width-1:0] r1_valid;
  macro_op_t [Width-1:0] r1_op;
  logic [Width-1:0] r2_valid;
  staged_t [Width-1:0] r2;
  brmask_t [Width-1:0] r2_brmask;
  source_t r2_third;
  logic r2_clk;

  // control
  logic kill;
  logic mispredict;
  brmask_t branch_clear;
  logic busy;
  logic restore_committed_q;
  logic restore_checkpoint_q;
  logic int_list_ready;
  logic fp_list_ready;

  // free lists
  preg_t [Width-1:0] int_head_reg;
  logic [Width-1:0][FpWidth-1:0] fp_head_reg;
  logic [IntCountWidth-1:0] int_count;
  logic [FpCountWidth-1:0] fp_count;
  logic [IntPointerWidth-1:0] int_head;
  logic [FpPointerWidth-1:0] fp_head;
  logic [Width-1:0] int_push;
  logic [Width-1:0] fp_push;
  preg_t [Width-1:0] fp_push_reg;
  logic [2:0] int_commit_count;
  logic [Width-1:0][FpWidth-1:0] fp_push_narrow;
  logic [Width-1:0] commit_map_write;
  logic [2:0] fp_commit_count;

  // maps
  areg_t [MapReads-1:0] map_read_areg;
  logic [MapReads-1:0] map_read_fp;
  preg_t [MapReads-1:0] map_read_preg;
  logic [Width-1:0] map_write;
  logic [Width-1:0] r2_fp_write;
  areg_t [Width-1:0] r2_rd;
  logic [Width-1:0] scoreboard_clear;
  logic [MapWidth-1:0] map_snapshot;

  // checkpoints
  brmask_t live;
  logic tag_free;
  brtag_t free_tag;
  logic save_q;
  brtag_t save_tag_q;
  logic [CheckpointWidth-1:0] restore_state;

  // R1
  logic [Width-1:0] r1_branch;
  logic [Width-1:0] r1_send;
  logic r1_fits;
  logic r1_go;
  logic [IntCountWidth:0] int_available;
  logic [FpCountWidth:0] fp_available;
  staged_t [Width-1:0] r1_staged;
  source_t r1_third;

  // slot classes of the gaps in each stage's group
  logic r1_stopped;
  slot_class_e r1_stop;
  slot_class_e r1_gap;
  slot_class_e split_gap;
  slot_class_e r2_gap;
  slot_class_e out_gap;

  // R2
  logic r2_any;
  logic r2_fire;
  preg_t [Width-1:0] r2_pdst;
  logic [2:0] r2_int_needs;
  logic [2:0] r2_fp_needs;
  renamed_op_t [Width-1:0] r2_renamed;
  logic r2_branch;
  preg_t r2_third_psrc;
  brtag_t r2_branch_tag;

  // output
  logic out_drain;
  logic [Lookups-1:0] ready_lookup;
  preg_t [Lookups-1:0] lookup_preg;
  logic [Lookups-1:0] lookup_fp;

  assign r1_valid = macro.valid & ~r1_done;
  assign r1_op = macro.op;
  assign mispredict = branch.valid && branch.mispredict;
  assign kill = flush.valid || mispredict;
  assign branch_clear = branch.valid ? brmask_t'(1) << branch.tag : '0;
  assign busy = restore_committed_q || restore_checkpoint_q || !int_list_ready || !fp_list_ready;

  // recovery takes one cycle: the checkpoint array has a registered read,
  // and the committed map then holds the commits of the flush cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restore_committed_q  <= 1'b1;
      restore_checkpoint_q <= 1'b0;
    end else begin
      restore_committed_q  <= flush.valid;
      restore_checkpoint_q <= mispredict && !flush.valid;
    end
  end

  // R1 group: up to the first branch, while registers and a checkpoint remain
  assign int_available = (IntCountWidth + 1)'(int_count) - (r2_any ? (IntCountWidth + 1)'(r2_int_needs) : '0);
  assign fp_available = (FpCountWidth + 1)'(fp_count) - (r2_any ? (FpCountWidth + 1)'(r2_fp_needs) : '0);

  dgf_rename_group group (
      .r1_valid     (r1_valid),
      .r1_op        (r1_op),
      .int_available(int_available),
      .fp_available (fp_available),
      .tag_free     (tag_free),
      .free_tag     (free_tag),
      .live         (live),
      .branch_clear (branch_clear),
      .r1_send      (r1_send),
      .r1_branch    (r1_branch),
      .r1_stopped   (r1_stopped),
      .r1_stop      (r1_stop),
      .map_read_areg(map_read_areg),
      .map_read_fp  (map_read_fp),
      .map_read_preg(map_read_preg),
      .r1_staged    (r1_staged),
      .r1_third     (r1_third)
  );

  assign r1_go = !kill && !busy && (!r2_any || r2_fire) && (r1_send != '0);
  assign r1_fits = (r1_valid & ~r1_send) == '0;
  // the same as r1_go taking every waiting op, with dispatch's late answer in the last gates
  assign macro.ready = !kill && !busy && ((r1_valid == '0) || (r1_fits && (!r2_any || out_drain)));

  // gap classes: a redirect, then the resource that stopped R1, then the rest of a group that R1
  // split, then decode
  always_comb begin
    if (kill || busy) begin
      r1_gap = SLOT_EMPTY_REDIRECT;
    end else if (r1_stopped) begin
      r1_gap = r1_stop;
    end else if (r1_done != '0) begin
      r1_gap = split_gap;
    end else if (macro.record_wait) begin
      r1_gap = SLOT_RECORDS;
    end else begin
      r1_gap = SLOT_EMPTY;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      split_gap <= SLOT_EMPTY;
      r2_gap    <= SLOT_EMPTY;
      out_gap   <= SLOT_EMPTY;
    end else begin
      if (r1_go && !r1_fits) split_gap <= r1_gap;
      if (kill) r2_gap <= SLOT_EMPTY_REDIRECT;
      else if (r1_go || r2_fire || !r2_any) r2_gap <= r1_gap;
      if (kill) out_gap <= SLOT_EMPTY_REDIRECT;
      else if (out_drain) out_gap <= r2_gap;
    end
  end

  assign renamed.gap = out_gap;

  always_ff @(posedge clk) begin
    if (!rst_n || kill || macro.ready) begin
      r1_done <= '0;
    end else if (r1_go) begin
      r1_done <= r1_done | r1_send;
    end
  end

  // R2: registers from the free lists, then the renamed op
  assign r2_any  = (r2_valid != '0);
  assign r2_fire = r2_any && out_drain && !kill;

  always_comb begin
    r2_int_needs  = '0;
    r2_fp_needs   = '0;
    r2_branch     = 1'b0;
    r2_branch_tag = '0;
    for (int slot = 0; slot < Width; slot++) begin
      if (!r2[slot].alloc_int && !r2[slot].alloc_fp) begin
        r2_pdst[slot] = '0;
      end else if (r2[slot].alloc_fp) begin
        r2_pdst[slot] = PREG_W'(fp_head_reg[r2[slot].alloc_rank]);
      end else begin
        r2_pdst[slot] = int_head_reg[r2[slot].alloc_rank];
      end
      if (r2_valid[slot]) begin
        r2_int_needs = r2_int_needs + 3'(r2[slot].alloc_int);
        r2_fp_needs  = r2_fp_needs + 3'(r2[slot].alloc_fp);
        if (r2[slot].brtag_valid) begin
          r2_branch     = 1'b1;
          r2_branch_tag = r2[slot].brtag;
        end
      end
    end
    r2_third_psrc = r2_third.dep ? r2_pdst[r2_third.slot] : r2_third.psrc;
    for (int slot = 0; slot < Width; slot++) begin
      preg_t [Sources-2:0] psrc;
      for (int source = 0; source < Sources - 1; source++) begin
        psrc[source] = r2[slot].src[source].dep ? r2_pdst[r2[slot].src[source].slot] :
            r2[slot].src[source].psrc;
      end
      r2_renamed[slot] = '0;
      r2_renamed[slot].m = r2[slot].m;
      r2_renamed[slot].psrc1 = psrc[0];
      r2_renamed[slot].psrc2 = psrc[1];
      // the one third source of the group is kept apart, in r2_third_psrc
      r2_renamed[slot].psrc3 = '0;
      r2_renamed[slot].pdst = r2_pdst[slot];
      r2_renamed[slot].old_pdst = r2[slot].old_dep ? r2_pdst[r2[slot].old_slot] : r2[slot].old_pdst;
      r2_renamed[slot].brmask = r2_brmask[slot] & ~branch_clear;
      r2_renamed[slot].brtag_valid = r2[slot].brtag_valid;
      r2_renamed[slot].brtag = r2[slot].brtag;
      map_write[slot] = r2_valid[slot] && r2[slot].writes;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      r2_valid <= '0;
    end else if (r1_go) begin
      r2_valid <= r1_send;
    end else if (r2_fire) begin
      r2_valid <= '0;
    end
  end

  dgf_clock_gate r2_gate (
      .clk        (clk),
      .enable     (r1_go),
      .test_enable(1'b0),
      .gated_clk  (r2_clk)
  );

  always_ff @(posedge r2_clk) begin
    r2       <= r1_staged;
    r2_third <= r1_third;
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Width; slot++) begin
      r2_brmask[slot] <= r1_go ? r1_staged[slot].brmask : r2_brmask[slot] & ~branch_clear;
    end
  end

  // the checkpoint is written from the registered map a cycle after R2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      save_q <= 1'b0;
    end else begin
      save_q <= r2_fire && r2_branch;
    end
  end

  always_ff @(posedge clk) begin
    save_tag_q <= r2_branch_tag;
  end

  dgf_rename_output output_stage (
      .clk          (clk),
      .rst_n        (rst_n),
      .kill         (kill),
      .r2_fire      (r2_fire),
      .r2_valid     (r2_valid),
      .r2_renamed   (r2_renamed),
      .r2_third_psrc(r2_third_psrc),
      .branch_clear (branch_clear),
      .out_drain    (out_drain),
      .valid        (renamed.valid),
      .op           (renamed.op),
      .steer        (renamed.steer),
      .taken        (renamed.taken),
      .lookup_preg  (lookup_preg),
      .lookup_fp    (lookup_fp),
      .ready_lookup (ready_lookup)
  );

  // commit returns old mappings and advances the committed state
  always_comb begin
    int_commit_count = '0;
    fp_commit_count  = '0;
    for (int slot = 0; slot < Width; slot++) begin
      logic writes;
      writes = commit.valid[slot] && commit.rd_valid[slot];
      int_push[slot] = writes && !commit.rd_fp[slot] && commit.old_pdst[slot] != '0;
      fp_push[slot] = writes && commit.rd_fp[slot];
      fp_push_reg[slot] = commit.old_pdst[slot];
      int_commit_count = int_commit_count + 3'(writes && !commit.rd_fp[slot] && commit.pdst[slot] != '0);
      fp_commit_count = fp_commit_count + 3'(writes && commit.rd_fp[slot]);
    end
  end

  dgf_rename_freelist #(
      .SLOTS  (INT_PREGS),
      .INITIAL(INT_PREGS - 32),
      .FIRST  (32),
      .WIDTH  (PREG_W)
  ) int_list (
      .clk               (clk),
      .rst_n             (rst_n),
      .ready             (int_list_ready),
      .head_reg          (int_head_reg),
      .count             (int_count),
      .head              (int_head),
      .pop_valid         (r2_fire),
      .pop_count         (r2_int_needs),
      .push_valid        (int_push),
      .push_reg          (commit.old_pdst),
      .commit_count      (int_commit_count),
      .restore_checkpoint(restore_checkpoint_q),
      .restore_head      (restore_state[FpPointerWidth+:IntPointerWidth]),
      .restore_committed (restore_committed_q)
  );

  dgf_rename_freelist #(
      .SLOTS  (FP_FREE_DEPTH),
      .INITIAL(FP_FREE_DEPTH),
      .FIRST  (32),
      .WIDTH  (FpWidth)
  ) fp_list (
      .clk               (clk),
      .rst_n             (rst_n),
      .ready             (fp_list_ready),
      .head_reg          (fp_head_reg),
      .count             (fp_count),
      .head              (fp_head),
      .pop_valid         (r2_fire),
      .pop_count         (r2_fp_needs),
      .push_valid        (fp_push),
      .push_reg          (fp_push_narrow),
      .commit_count      (fp_commit_count),
      .restore_checkpoint(restore_checkpoint_q),
      .restore_head      (restore_state[0+:FpPointerWidth]),
      .restore_committed (restore_committed_q)
  );

  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      fp_push_narrow[slot] = FpWidth'(fp_push_reg[slot]);
    end
  end

  dgf_rename_map #(
      .READS(MapReads)
  ) maps (
      .clk               (clk),
      .rst_n             (rst_n),
      .read_areg         (map_read_areg),
      .read_fp           (map_read_fp),
      .read_preg         (map_read_preg),
      .write_valid       (map_write),
      .write_fp          (r2_fp_write),
      .write_areg        (r2_rd),
      .write_preg        (r2_pdst),
      .write_fire        (r2_fire),
      .commit_valid      (commit_map_write),
      .commit_fp         (commit.rd_fp),
      .commit_areg       (commit.rd),
      .commit_preg       (commit.pdst),
      .snapshot          (map_snapshot),
      .restore_checkpoint(restore_checkpoint_q && !restore_committed_q),
      .restore_snapshot  (restore_state[CheckpointWidth-1-:MapWidth]),
      .restore_committed (restore_committed_q)
  );

  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      r2_fp_write[slot] = r2[slot].m.rd_fp;
      r2_rd[slot] = r2[slot].m.rd;
      commit_map_write[slot] = commit.valid[slot] && commit.rd_valid[slot];
    end
  end

  dgf_rename_checkpoint #(
      .WIDTH(CheckpointWidth)
  ) checkpoints (
      .clk          (clk),
      .rst_n        (rst_n),
      .live         (live),
      .free_valid   (tag_free),
      .free_tag     (free_tag),
      .allocate     (r1_go && ((r1_send & r1_branch) != '0)),
      .save         (save_q),
      .save_tag     (save_tag_q),
      .save_state   ({map_snapshot, int_head, fp_head}),
      .resolve      (branch.valid),
      .resolve_tag  (branch.tag),
      .mispredict   (branch.mispredict),
      .flush        (flush.valid),
      .restore_state(restore_state)
  );

  dgf_rename_scoreboard #(
      .LOOKUPS(Lookups)
  ) scoreboard (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (ready),
      .clear_valid (scoreboard_clear),
      .clear_fp    (r2_fp_write),
      .clear_preg  (r2_pdst),
      .lookup_preg (lookup_preg),
      .lookup_fp   (lookup_fp),
      .lookup_ready(ready_lookup)
  );

  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      scoreboard_clear[slot] = r2_fire && r2_valid[slot] && (r2[slot].alloc_int || r2[slot].alloc_fp);
    end
  end

endmodule
