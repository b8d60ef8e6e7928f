module dgf_rename
  import dgf_pkg::*;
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

  localparam int unsigned Width = RENAME_WIDTH;
  localparam int unsigned Sources = 3;
  localparam int unsigned FpWidth = $clog2(FP_PREGS);
  localparam int unsigned IntPointerWidth = $clog2(INT_FREE_DEPTH + 1) + 1;
  localparam int unsigned FpPointerWidth = $clog2(FP_FREE_DEPTH) + 1;
  localparam int unsigned IntCountWidth = $clog2(INT_FREE_DEPTH + 2);
  localparam int unsigned FpCountWidth = $clog2(FP_FREE_DEPTH + 1);
  localparam int unsigned MapWidth = 31 * PREG_W + 32 * FpWidth;
  localparam int unsigned CheckpointWidth = MapWidth + IntPointerWidth + FpPointerWidth;
  localparam int unsigned MapReads = 3 * Width + 1;
  localparam int unsigned ThirdPort = 3 * Width;
  localparam int unsigned Lookups = 2 * Width + 1;
  localparam int unsigned ThirdLookup = 2 * Width;

  typedef logic [1:0] slot_t;

  // a source of the group in R2, fed by an older op of the same group when dep is set
  typedef struct packed {
    preg_t psrc;
    logic  dep;
    slot_t slot;
  } source_t;

  // a macro-op between R1 and R2; sources fed by an older op of the same
  // group wait for that op's register from the free list in R2
  typedef struct packed {
    macro_op_t             m;
    source_t [Sources-2:0] src;
    preg_t                 old_pdst;
    logic                  old_dep;
    slot_t                 old_slot;
    logic                  writes;
    logic                  alloc_int;
    logic                  alloc_fp;
    slot_t                 alloc_rank;
    brmask_t               brmask;
    logic                  brtag_valid;
    brtag_t                brtag;
  } staged_t;

  // pipeline registers; payloads sit behind clock gates and only the
  // branch masks update while a stage holds
  logic [Width-1:0] r1_done;
  logic [Width-1:0] r1_valid;
  macro_op_t [Width-1:0] r1_op;
  logic [Width-1:0] r2_valid;
  staged_t [Width-1:0] r2;
  brmask_t [Width-1:0] r2_brmask;
  logic [Width-1:0] out_valid;
  renamed_op_t [Width-1:0] out_op;
  steer_t [Width-1:0] out_steer;
  brmask_t [Width-1:0] out_brmask;
  source_t r2_third;
  preg_t out_third;
  logic r2_clk;
  logic out_clk;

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
  areg_t [Width-1:0][Sources:0] lookup_areg;
  logic [Width-1:0][Sources:0] lookup_in_fp;
  preg_t [Width-1:0][Sources:0] lookup_map;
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
  logic [Width-1:0] r1_writes;
  logic [Width-1:0] r1_zero;
  logic [Width-1:0] r1_alloc_int;
  logic [Width-1:0] r1_alloc_fp;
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
  logic [Width-1:0][2:0] r2_rank;
  logic [2:0] r2_count;
  steer_t [Width-1:0] r2_steer;
  logic [Width-1:0][2:0] out_rank;
  logic [Width-1:0] out_taken;
  logic out_drain;
  logic [2:0] out_count;
  logic [Width-1:0] out_level;
  logic [2:0] out_left;
  logic [Lookups-1:0] ready_lookup;
  preg_t [Lookups-1:0] lookup_preg;
  logic [Lookups-1:0] lookup_fp;

  // only the operation and register fields decide a zero idiom
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic zero_idiom(macro_op_t m);
    logic first_zero;
    logic second_zero;
    logic same;
    first_zero = !m.rs1_valid || (!m.rs1_fp && m.rs1 == '0);
    second_zero = m.rs2_valid ? (!m.rs2_fp && m.rs2 == '0) : (m.f.imm == '0);
    same = m.rs1_valid && m.rs2_valid && !m.rs1_fp && !m.rs2_fp && (m.rs1 == m.rs2);
    if (m.f.fu != FU_ALU || m.f.fuse != FUSE_NONE) begin
      return 1'b0;
    end
    case (m.f.op)
      6'(ALU_ADD), 6'(ALU_ADDW), 6'(ALU_OR): return first_zero && second_zero;
      6'(ALU_XOR), 6'(ALU_SUB), 6'(ALU_SUBW): return (first_zero && second_zero) || same;
      6'(ALU_SLL), 6'(ALU_SRL), 6'(ALU_SRA), 6'(ALU_SLLW), 6'(ALU_SRLW), 6'(ALU_SRAW):
      return first_zero;
      default: return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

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

  // R1 classification
  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      macro_op_t m;
      m = r1_op[slot];
      r1_writes[slot] = m.rd_valid && !m.fault.valid && (m.rd_fp || m.rd != '0);
      r1_zero[slot] = r1_writes[slot] && !m.rd_fp && (m.f.zero_idiom || zero_idiom(m));
      r1_alloc_int[slot] = r1_writes[slot] && !m.rd_fp && !r1_zero[slot];
      r1_alloc_fp[slot] = r1_writes[slot] && m.rd_fp;
      r1_branch[slot] = !m.fault.valid && m.f.fu == FU_BRANCH && m.f.br_cond != BR_JAL;
    end
  end

  // R1 group: up to the first branch, while registers and a checkpoint remain
  assign int_available = (IntCountWidth + 1)'(int_count) - (r2_any ? (IntCountWidth + 1)'(r2_int_needs) : '0);
  assign fp_available = (FpCountWidth + 1)'(fp_count) - (r2_any ? (FpCountWidth + 1)'(r2_fp_needs) : '0);

  // one map port serves the third sources of a group, which matches the one
  // fused multiply-add a cycle that FP0 accepts
  always_comb begin
    logic open;
    logic third_taken;
    logic [2:0] int_needed;
    logic [2:0] fp_needed;
    open        = 1'b1;
    third_taken = 1'b0;
    int_needed  = '0;
    fp_needed   = '0;
    r1_stopped  = 1'b0;
    r1_stop     = SLOT_EMPTY;
    for (int slot = 0; slot < Width; slot++) begin
      int_needed = int_needed + 3'(r1_valid[slot] && r1_alloc_int[slot]);
      fp_needed  = fp_needed + 3'(r1_valid[slot] && r1_alloc_fp[slot]);
      if (r1_valid[slot]) begin
        if ((IntCountWidth + 1)'(int_needed) > int_available ||
            (FpCountWidth + 1)'(fp_needed) > fp_available ||
            (r1_branch[slot] && !tag_free) || (r1_op[slot].rs3_valid && third_taken)) begin
          if (open) begin
            r1_stopped = 1'b1;
            if ((IntCountWidth + 1)'(int_needed) > int_available ||
                (FpCountWidth + 1)'(fp_needed) > fp_available) begin
              r1_stop = SLOT_REGISTERS;
            end else if (r1_branch[slot] && !tag_free) begin
              r1_stop = SLOT_CHECKPOINTS;
            end else begin
              // the one third-source port matches fp0's one multiply-add a cycle
              r1_stop = SLOT_FP0;
            end
          end
          open = 1'b0;
        end
      end
      r1_send[slot] = r1_valid[slot] && open;
      if (r1_valid[slot] && r1_branch[slot]) begin
        open = 1'b0;
      end
      if (r1_valid[slot] && r1_op[slot].rs3_valid) begin
        third_taken = 1'b1;
      end
    end
  end

  assign r1_go = !kill && !busy && (!r2_any || r2_fire) && (r1_send != '0);
  assign r1_fits = (r1_valid & ~r1_send) == '0;
  // the same as r1_go taking every waiting op, with dispatch's late answer in the last gates
  assign macro.ready = !kill && !busy && ((r1_valid == '0) || (r1_fits && (!r2_any || out_drain)));

  // R1 map lookups: rs1, rs2, rs3 and the old mapping of rd
  always_comb begin
    map_read_areg[ThirdPort] = '0;
    map_read_fp[ThirdPort]   = 1'b1;
    for (int slot = Width - 1; slot >= 0; slot--) begin
      if (r1_valid[slot] && r1_op[slot].rs3_valid) begin
        map_read_areg[ThirdPort] = r1_op[slot].rs3;
      end
    end
    for (int slot = 0; slot < Width; slot++) begin
      map_read_areg[3*slot+0] = r1_op[slot].rs1;
      map_read_fp[3*slot+0] = r1_op[slot].rs1_fp;
      map_read_areg[3*slot+1] = r1_op[slot].rs2;
      map_read_fp[3*slot+1] = r1_op[slot].rs2_fp;
      map_read_areg[3*slot+2] = r1_op[slot].rd;
      map_read_fp[3*slot+2] = r1_op[slot].rd_fp;
      lookup_areg[slot] = {r1_op[slot].rd, r1_op[slot].rs3, r1_op[slot].rs2, r1_op[slot].rs1};
      lookup_in_fp[slot] = {r1_op[slot].rd_fp, 1'b1, r1_op[slot].rs2_fp, r1_op[slot].rs1_fp};
      lookup_map[slot] = {
        map_read_preg[3*slot+2],
        map_read_preg[ThirdPort],
        map_read_preg[3*slot+1],
        map_read_preg[3*slot+0]
      };
    end
  end

  // R1 dependences: an older op of the group, else the map, which already
  // shows the writes of the group in R2
  always_comb begin
    logic third_found;
    r1_staged   = '0;
    r1_third    = '0;
    third_found = 1'b0;
    for (int slot = 0; slot < Width; slot++) begin
      logic [int'(Sources):0] lookup_valid;
      lookup_valid = {
        r1_writes[slot], r1_op[slot].rs3_valid, r1_op[slot].rs2_valid, r1_op[slot].rs1_valid
      };
      r1_staged[slot].m = r1_op[slot];
      r1_staged[slot].m.f.zero_idiom = r1_op[slot].f.zero_idiom || r1_zero[slot];
      r1_staged[slot].m.rd_valid = r1_op[slot].rd_valid && !r1_op[slot].fault.valid;
      // later stages read the physical sources only
      r1_staged[slot].m.rs1 = '0;
      r1_staged[slot].m.rs2 = '0;
      r1_staged[slot].m.rs3 = '0;
      r1_staged[slot].writes = r1_writes[slot];
      r1_staged[slot].alloc_int = r1_alloc_int[slot];
      r1_staged[slot].alloc_fp = r1_alloc_fp[slot];
      r1_staged[slot].alloc_rank = '0;
      for (int older = 0; older < slot; older++) begin
        if (r1_valid[older] && (r1_op[slot].rd_fp ? r1_alloc_fp[older] : r1_alloc_int[older])) begin
          r1_staged[slot].alloc_rank = r1_staged[slot].alloc_rank + 1'b1;
        end
      end
      r1_staged[slot].brmask = live & ~branch_clear;
      r1_staged[slot].brtag_valid = r1_branch[slot];
      r1_staged[slot].brtag = free_tag;

      for (int source = 0; source <= Sources; source++) begin
        areg_t areg;
        logic  fp;
        logic  in_group;
        logic  group_zero;
        slot_t group_slot;
        preg_t resolved;
        areg = lookup_areg[slot][source];
        fp = lookup_in_fp[slot][source];
        in_group = 1'b0;
        group_zero = 1'b0;
        group_slot = '0;
        for (int older = 0; older < slot; older++) begin
          if (r1_valid[older] && r1_writes[older] && r1_op[older].rd == areg &&
              r1_op[older].rd_fp == fp) begin
            in_group   = 1'b1;
            group_zero = r1_zero[older];
            group_slot = slot_t'(older);
          end
        end
        if (!lookup_valid[source] || (!fp && areg == '0) || in_group) begin
          resolved = '0;
        end else begin
          resolved = lookup_map[slot][source];
        end
        if (source == Sources) begin
          r1_staged[slot].old_pdst = resolved;
          r1_staged[slot].old_dep  = lookup_valid[source] && in_group && !group_zero;
          r1_staged[slot].old_slot = group_slot;
        end else if (source == Sources - 1) begin
          if (r1_valid[slot] && lookup_valid[source] && !third_found) begin
            r1_third.psrc = resolved;
            r1_third.dep  = in_group && !group_zero;
            r1_third.slot = group_slot;
          end
        end else begin
          r1_staged[slot].src[source].psrc = resolved;
          r1_staged[slot].src[source].dep  = lookup_valid[source] && in_group && !group_zero;
          r1_staged[slot].src[source].slot = group_slot;
        end
      end
      if (r1_valid[slot] && r1_op[slot].rs3_valid) begin
        third_found = 1'b1;
      end
    end
  end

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
      // the one third source of the group is kept apart, see out_third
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

  // output stage, taken by dispatch in order. Each op's rank among the valid ones and the
  // count are registered, so dispatch's valid bits and operand selects start at flops.
  always_comb begin
    logic [2:0] rank;
    rank = '0;
    for (int position = 0; position < Width; position++) begin
      r2_rank[position] = rank;
      r2_steer[position] = macro_steer(r2[position].m);
      rank = rank + 3'(r2_valid[position]);
    end
    r2_count = rank;
  end

  always_comb begin
    for (int position = 0; position < Width; position++) begin
      out_taken[position] = out_valid[position] && (out_rank[position] < renamed.taken);
    end
  end

  assign out_drain = (renamed.taken >= out_count);
  assign out_left  = out_count - renamed.taken;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      out_valid <= '0;
      out_count <= '0;
      out_level <= '0;
      out_rank  <= '0;
    end else if (r2_fire) begin
      out_valid <= r2_valid;
      out_count <= r2_count;
      for (int slot = 0; slot < Width; slot++) out_level[slot] <= r2_count > 3'(slot);
      out_rank <= r2_rank;
    end else begin
      out_valid <= out_valid & ~out_taken;
      out_count <= out_left;
      for (int slot = 0; slot < Width; slot++) out_level[slot] <= out_left > 3'(slot);
      for (int position = 0; position < Width; position++) begin
        out_rank[position] <= out_rank[position] - renamed.taken;
      end
    end
  end

  dgf_clock_gate out_gate (
      .clk        (clk),
      .enable     (r2_fire),
      .test_enable(1'b0),
      .gated_clk  (out_clk)
  );

  always_ff @(posedge out_clk) begin
    out_op    <= r2_renamed;
    out_steer <= r2_steer;
    out_third <= r2_third_psrc;
  end

  always_ff @(posedge clk) begin
    for (int position = 0; position < Width; position++) begin
      out_brmask[position] <= r2_fire ? r2_renamed[position].brmask :
          out_brmask[position] & ~branch_clear;
    end
  end

  // ready bits come straight from the scoreboard, which dispatch updates
  // with the same cycle's wakeups and cancels
  always_comb begin
    lookup_preg[ThirdLookup] = out_third;
    lookup_fp[ThirdLookup]   = 1'b1;
    for (int position = 0; position < Width; position++) begin
      lookup_preg[2*position+0] = out_op[position].psrc1;
      lookup_fp[2*position+0]   = out_op[position].m.rs1_valid && out_op[position].m.rs1_fp;
      lookup_preg[2*position+1] = out_op[position].psrc2;
      lookup_fp[2*position+1]   = out_op[position].m.rs2_valid && out_op[position].m.rs2_fp;
    end
  end

  always_comb begin
    renamed.op    = '0;
    renamed.steer = '0;
    for (int slot = 0; slot < Width; slot++) begin
      renamed.valid[slot] = out_level[slot];
      for (int position = slot; position < Width; position++) begin
        if (out_valid[position] && out_rank[position] == 3'(slot)) begin
          renamed.op[slot] = out_op[position];
          renamed.steer[slot] = out_steer[position];
          renamed.op[slot].brmask = out_brmask[position];
          renamed.op[slot].psrc1_ready = ready_lookup[2*position+0];
          renamed.op[slot].psrc2_ready = ready_lookup[2*position+1];
          if (out_op[position].m.rs3_valid) begin
            renamed.op[slot].psrc3 = out_third;
            renamed.op[slot].psrc3_ready = ready_lookup[ThirdLookup];
          end else begin
            renamed.op[slot].psrc3_ready = 1'b1;
          end
        end
      end
    end
  end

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
