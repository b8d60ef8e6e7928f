module dgf_rename_group
  import dgf_pkg::*;
  import dgf_rename_pkg::*;
(
    // ops in R1 and the resources left for them
    input logic      [      Width-1:0] r1_valid,
    input macro_op_t [      Width-1:0] r1_op,
    input logic      [IntCountWidth:0] int_available,
    input logic      [ FpCountWidth:0] fp_available,
    input logic                        tag_free,
    input brtag_t                      free_tag,
    input brmask_t                     live,
    input brmask_t                     branch_clear,

    // the group sent on, and why it stopped short
    output logic        [Width-1:0] r1_send,
    output logic        [Width-1:0] r1_branch,
    output logic                    r1_stopped,
    output slot_class_e             r1_stop,

    // map reads
    output areg_t [MapReads-1:0] map_read_areg,
    output logic  [MapReads-1:0] map_read_fp,
    input  preg_t [MapReads-1:0] map_read_preg,

    // ops for R2
    output staged_t [Width-1:0] r1_staged,
    output source_t             r1_third
);

  logic [Width-1:0] r1_writes;
  logic [Width-1:0] r1_zero;
  logic [Width-1:0] r1_alloc_int;
  logic [Width-1:0] r1_alloc_fp;
  areg_t [Width-1:0][Sources:0] lookup_areg;
  logic [Width-1:0][Sources:0] lookup_in_fp;
  preg_t [Width-1:0][Sources:0] lookup_map;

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

  // R1 group: up to the first branch, while registers and a checkpoint remain. one map port
  // serves the third sources of a group, which matches the one fused multiply-add a cycle that
  // FP0 accepts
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

endmodule
