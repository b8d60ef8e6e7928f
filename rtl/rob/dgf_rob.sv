module dgf_rob
  import dgf_pkg::*;
  import dgf_rob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dgf_rob_alloc_if.rob     rob_alloc,
    dgf_complete_if.rob_side done_alu0,
    dgf_complete_if.rob_side done_alu1,
    dgf_complete_if.rob_side done_alubr,
    dgf_complete_if.rob_side done_muldiv,
    dgf_complete_if.rob_side done_ld,
    dgf_complete_if.rob_side done_st,
    dgf_complete_if.rob_side done_fp0,
    dgf_complete_if.rob_side done_fp1,
    dgf_branch_if.sink       branch,
    dgf_commit_if.rob        commit,
    dgf_flush_if.rob         flush,
    dgf_csr_if.rob           csr,
    dgf_csr_access_if.rob    csr_access,
    dgf_fence_if.rob         fence,
    dgf_buserr_if.rob        dcache_buserr,
    dgf_buserr_if.rob        l2_buserr,
    dgf_event_if.rob         events,
    dgf_trace_if.rob         trace,

    input logic        msip,
    input logic        mtip,
    input logic        meip,
    input logic        seip,
    input logic [63:0] mtime,
    input logic [63:0] hart_id
);

  // interrupt lines
  logic [3:0] irq_sync;

  dgf_sync #(
      .WIDTH(4)
  ) u_irq_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({seip, meip, mtip, msip}),
      .q    (irq_sync)
  );

  // window
  rob_id_t                       head;
  rob_count_t                    count;
  logic                          window_closed;
  logic                          alloc_accept;
  logic                          squash_valid;
  rob_id_t                       squash_rob;

  // allocation
  rob_entry_t [RENAME_WIDTH-1:0] alloc_entry;
  logic       [RENAME_WIDTH-1:0] alloc_valid;
  rob_event_t                    alloc_event;

  function automatic head_kind_e head_kind(fu_e fu, logic [3:0] op);
    if (fu == FU_CSR) return KIND_CSR;
    if (fu == FU_AMO) return KIND_ATOMIC;
    if (fu != FU_SYSTEM) return KIND_PLAIN;
    unique case (sys_op_e'(op))
      SYS_ECALL:      return KIND_ECALL;
      SYS_EBREAK:     return KIND_EBREAK;
      SYS_MRET:       return KIND_MRET;
      SYS_SRET:       return KIND_SRET;
      SYS_WFI:        return KIND_WFI;
      SYS_FENCE:      return KIND_FENCE;
      SYS_FENCE_TSO:  return KIND_FENCE;
      SYS_FENCE_I:    return KIND_FENCE_I;
      SYS_SFENCE_VMA: return KIND_SFENCE;
      default:        return KIND_PLAIN;
    endcase
  endfunction

  // a fault in the upper half of an instruction reports its pc plus two. The carries of the
  // increment come from a prefix tree of ands, because a plain add maps to a chain.
  function automatic xlen_t plus_two(xlen_t value);
    xlen_t ones;
    xlen_t next;
    ones = value;
    ones[0] = 1'b1;
    for (int level = 0; level < 6; level++) begin
      next = ones;
      for (int i = 1 << level; i < XLEN; i++) next[i] = ones[i] & ones[i-(1<<level)];
      ones = next;
    end
    return value ^ {ones[XLEN-2:1], 1'b1, 1'b0};
  endfunction

  xlen_t [RENAME_WIDTH-1:0] fault_tval;

  always_comb begin
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      fault_tval[j] = rob_alloc.op[j].m.fault.tval_upper ?
          plus_two(vaddr_sext(rob_alloc.op[j].m.pc)) : vaddr_sext(rob_alloc.op[j].m.pc);
    end
  end

  always_comb begin
    alloc_event       = '0;
    alloc_event.valid = 1'b0;
    for (int j = RENAME_WIDTH - 1; j >= 0; j--) begin
      logic is_lr;
      is_lr = (rob_alloc.op[j].m.f.fu == FU_AMO) &&
              (amo_op_e'(rob_alloc.op[j].m.f.op[3:0]) == AMO_LR);
      alloc_valid[j] = rob_alloc.valid[j] && alloc_accept;
      alloc_entry[j].pc = rob_alloc.op[j].m.pc;
      alloc_entry[j].insn = rob_alloc.op[j].m.insn;
      alloc_entry[j].insn2 = rob_alloc.op[j].m.insn2;
      alloc_entry[j].fused = (rob_alloc.op[j].m.f.fuse != FUSE_NONE);
      alloc_entry[j].rvc = rob_alloc.op[j].m.f.rvc;
      alloc_entry[j].rvc2 = rob_alloc.op[j].m.f.rvc2;
      alloc_entry[j].kind = head_kind(rob_alloc.op[j].m.f.fu, rob_alloc.op[j].m.f.op[3:0]);
      alloc_entry[j].serialize = rob_alloc.op[j].m.f.serialize;
      alloc_entry[j].rd_valid = rob_alloc.op[j].m.rd_valid;
      alloc_entry[j].rd_fp = rob_alloc.op[j].m.rd_fp;
      alloc_entry[j].rd = rob_alloc.op[j].m.rd;
      alloc_entry[j].pdst = rob_alloc.op[j].pdst;
      alloc_entry[j].old_pdst = rob_alloc.op[j].old_pdst;
      alloc_entry[j].load = (rob_alloc.op[j].m.f.fu == FU_LOAD) || is_lr;
      alloc_entry[j].store      = (rob_alloc.op[j].m.f.fu == FU_STORE) ||
                                  ((rob_alloc.op[j].m.f.fu == FU_AMO) && !is_lr);
      alloc_entry[j].record = rob_alloc.op[j].m.pred.brq_valid;

      // the oldest fetch fault of the group wins
      if (alloc_valid[j] && rob_alloc.op[j].m.fault.valid) begin
        alloc_event.valid = 1'b1;
        alloc_event.rob = rob_alloc.next_id[j];
        alloc_event.replay = 1'b0;
        alloc_event.cause = rob_alloc.op[j].m.fault.cause;
        alloc_event.tval = fault_tval[j];
      end
    end
  end

  // completions inside the window
  logic      [NumDonePorts-1:0]      done_request;
  rob_id_t   [NumDonePorts-1:0]      done_rob;
  uop_part_e [NumDonePorts-1:0]      done_part;
  exc_t      [NumDonePorts-1:0]      done_exc;
  xlen_t     [NumDonePorts-1:0]      done_tval;
  logic      [NumDonePorts-1:0]      done_replay;
  logic      [NumDonePorts-1:0][4:0] done_fflags;
  logic      [NumDonePorts-1:0]      done_valid;

  assign done_request = {
    done_fp1.valid,
    done_fp0.valid,
    done_st.valid,
    done_ld.valid,
    done_muldiv.valid,
    done_alubr.valid,
    done_alu1.valid,
    done_alu0.valid
  };
  assign done_rob = {
    done_fp1.rob,
    done_fp0.rob,
    done_st.rob,
    done_ld.rob,
    done_muldiv.rob,
    done_alubr.rob,
    done_alu1.rob,
    done_alu0.rob
  };
  assign done_part = {
    done_fp1.part,
    done_fp0.part,
    done_st.part,
    done_ld.part,
    done_muldiv.part,
    done_alubr.part,
    done_alu1.part,
    done_alu0.part
  };
  assign done_exc = {
    done_fp1.exc,
    done_fp0.exc,
    done_st.exc,
    done_ld.exc,
    done_muldiv.exc,
    done_alubr.exc,
    done_alu1.exc,
    done_alu0.exc
  };
  assign done_tval = {
    done_fp1.tval,
    done_fp0.tval,
    done_st.tval,
    done_ld.tval,
    done_muldiv.tval,
    done_alubr.tval,
    done_alu1.tval,
    done_alu0.tval
  };
  assign done_replay = {
    done_fp1.replay,
    done_fp0.replay,
    done_st.replay,
    done_ld.replay,
    done_muldiv.replay,
    done_alubr.replay,
    done_alu1.replay,
    done_alu0.replay
  };
  assign done_fflags = {
    done_fp1.fflags,
    done_fp0.fflags,
    done_st.fflags,
    done_ld.fflags,
    done_muldiv.fflags,
    done_alubr.fflags,
    done_alu1.fflags,
    done_alu0.fflags
  };

  // late completions of squashed or flushed micro-ops are dropped
  always_comb begin
    for (int p = 0; p < NumDonePorts; p++) begin
      done_valid[p] = done_request[p] && !window_closed && (rob_distance(head, done_rob[p]) < count)
          && !(squash_valid && rob_older(squash_rob, done_rob[p]));
    end
  end

  // a taken jump to a non-canonical target, for the fault at that target
  localparam int DoneAluBr = 2;

  logic jump_noncanonical;
  logic jump_full_valid;

  assign jump_noncanonical = vaddr_from_full(done_alubr.tval).invalid;
  assign jump_full_valid   = done_valid[DoneAluBr] && done_alubr.taken && jump_noncanonical;

  // entry array
  logic       [   ROB_IDX_W-1:0]      read_idx;
  rob_entry_t [COMMIT_WIDTH-1:0]      slot_entry;
  logic       [COMMIT_WIDTH-1:0]      slot_done;
  logic       [COMMIT_WIDTH-1:0][4:0] slot_fflags;
  rob_event_t                         event_q;
  logic                               event_clear;

  dgf_rob_array u_array (
      .clk           (clk),
      .rst_n         (rst_n),
      .alloc_valid   (alloc_valid),
      .alloc_id      (rob_alloc.next_id),
      .alloc_entry   (alloc_entry),
      .alloc_complete(rob_alloc.complete),
      .alloc_event   (alloc_event),
      .done_valid    (done_valid),
      .done_rob      (done_rob),
      .done_part     (done_part),
      .done_exc      (done_exc),
      .done_tval     (done_tval),
      .done_replay   (done_replay),
      .done_fflags   (done_fflags),
      .squash_valid  (squash_valid),
      .squash_rob    (squash_rob),
      .event_clear   (event_clear),
      .read_idx      (read_idx),
      .head_idx      (head.idx),
      .slot_entry    (slot_entry),
      .slot_done     (slot_done),
      .slot_fflags   (slot_fflags),
      .event_q       (event_q)
  );

  // csr file and counters
  priv_e                   priv;
  logic                    tsr;
  logic                    tw;
  logic                    tvm;
  logic                    irq_pending;
  logic       [       4:0] irq_code;
  logic                    wfi_wake;
  xlen_t                   redirect_target;
  logic       [      11:0] trace_addr;
  xlen_t                   trace_value;
  logic                    csr_write_valid;
  logic       [      11:0] csr_write_addr;
  xlen_t                   csr_write_data;
  logic                    csr_write_keep;
  logic                    trap_valid;
  logic                    trap_interrupt;
  logic       [       4:0] trap_code;
  xlen_t                   trap_tval;
  xlen_t                   trap_epc;
  logic                    xret_valid;
  logic                    xret_machine;
  logic                    commit_fs_dirty;
  logic       [       4:0] commit_fflags;
  logic       [       3:0] retired;
  logic       [       8:0] count_inhibit;
  hpm_event_t [NumHpm-1:0] hpm_event;
  xlen_t                   mcycle;
  xlen_t                   minstret;
  xlen_t      [NumHpm-1:0] hpm_counter;

  dgf_rob_csr u_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .hart_id            (hart_id),
      .mtime              (mtime),
      .msip               (irq_sync[0]),
      .mtip               (irq_sync[1]),
      .meip               (irq_sync[2]),
      .seip               (irq_sync[3]),
      .dcache_buserr_valid(dcache_buserr.valid),
      .dcache_buserr_kind (dcache_buserr.kind),
      .dcache_buserr_addr (dcache_buserr.addr),
      .l2_buserr_valid    (l2_buserr.valid),
      .l2_buserr_kind     (l2_buserr.kind),
      .l2_buserr_addr     (l2_buserr.addr),
      .read_valid         (csr_access.read_valid),
      .read_addr          (csr_access.read_addr),
      .read_write_intent  (csr_access.read_write_intent),
      .read_data          (csr_access.read_data),
      .read_illegal       (csr_access.read_illegal),
      .read_seip_external (csr_access.read_seip_external),
      .trace_addr         (trace_addr),
      .trace_value        (trace_value),
      .write_valid        (csr_write_valid),
      .write_addr         (csr_write_addr),
      .write_data         (csr_write_data),
      .trap_valid         (trap_valid),
      .trap_interrupt     (trap_interrupt),
      .trap_code          (trap_code),
      .trap_tval          (trap_tval),
      .trap_epc           (trap_epc),
      .xret_valid         (xret_valid),
      .xret_machine       (xret_machine),
      .redirect_target    (redirect_target),
      .commit_fs_dirty    (commit_fs_dirty),
      .commit_fflags      (commit_fflags),
      .mcycle             (mcycle),
      .minstret           (minstret),
      .hpm_counter        (hpm_counter),
      .count_inhibit      (count_inhibit),
      .hpm_event          (hpm_event),
      .priv               (priv),
      .tsr                (tsr),
      .tw                 (tw),
      .tvm                (tvm),
      .irq_pending        (irq_pending),
      .irq_code           (irq_code),
      .wfi_wake           (wfi_wake),
      .csr                (csr)
  );

  dgf_rob_counters u_counters (
      .clk          (clk),
      .rst_n        (rst_n),
      .count_inhibit(count_inhibit),
      .hpm_event    (hpm_event),
      .retired      (retired),
      .mispredict   (branch.valid && branch.mispredict),
      .committed    (commit.valid),
      .events       (events),
      .read_valid   (csr_access.read_valid),
      .read_index   (csr_access.read_addr[4:0]),
      .write_valid  (csr_write_valid),
      .write_addr   (csr_write_addr),
      .write_data   (csr_write_data),
      .write_keep   (csr_write_keep),
      .mcycle       (mcycle),
      .minstret     (minstret),
      .hpm_counter  (hpm_counter)
  );

  // commit
  dgf_rob_commit u_commit (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_request      (rob_alloc.valid),
      .alloc_accept       (alloc_accept),
      .next_id            (rob_alloc.next_id),
      .free               (rob_alloc.free),
      .head               (head),
      .count              (count),
      .window_closed      (window_closed),
      .mispredict         (branch.valid && branch.mispredict),
      .mispredict_rob     (branch.rob),
      .jump_full_valid    (jump_full_valid),
      .jump_full          (done_alubr.tval),
      .squash_valid       (squash_valid),
      .squash_rob         (squash_rob),
      .pending_write_valid(csr_access.write_valid),
      .pending_write_rob  (csr_access.write_rob),
      .pending_write_data (csr_access.write_data),
      .read_idx           (read_idx),
      .slot_entry         (slot_entry),
      .slot_done          (slot_done),
      .slot_fflags        (slot_fflags),
      .event_q            (event_q),
      .event_clear        (event_clear),
      .priv               (priv),
      .tsr                (tsr),
      .tw                 (tw),
      .tvm                (tvm),
      .irq_pending        (irq_pending),
      .irq_code           (irq_code),
      .wfi_wake           (wfi_wake),
      .redirect_target    (redirect_target),
      .trace_addr         (trace_addr),
      .trace_value        (trace_value),
      .csr_write_valid    (csr_write_valid),
      .csr_write_addr     (csr_write_addr),
      .csr_write_data     (csr_write_data),
      .csr_write_keep     (csr_write_keep),
      .trap_valid         (trap_valid),
      .trap_interrupt     (trap_interrupt),
      .trap_code          (trap_code),
      .trap_tval          (trap_tval),
      .trap_epc           (trap_epc),
      .xret_valid         (xret_valid),
      .xret_machine       (xret_machine),
      .commit_fs_dirty    (commit_fs_dirty),
      .commit_fflags      (commit_fflags),
      .retired            (retired),
      .commit             (commit),
      .flush              (flush),
      .fence              (fence),
      .trace              (trace)
  );

endmodule
