module dgf_rob_commit
  import dgf_pkg::*;
  import dgf_rob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation
    input  logic       [RENAME_WIDTH-1:0] alloc_request,
    output logic                          alloc_accept,
    output rob_id_t    [RENAME_WIDTH-1:0] next_id,
    output rob_count_t                    free,

    // window
    output rob_id_t    head,
    output rob_count_t count,
    output logic       window_closed,

    // branch kill
    input  logic    mispredict,
    input  rob_id_t mispredict_rob,
    output logic    squash_valid,
    output rob_id_t squash_rob,
    input  logic    jump_full_valid,
    input  xlen_t   jump_full,

    // csr value sent by the head csr or sfence micro-op
    input logic    pending_write_valid,
    input rob_id_t pending_write_rob,
    input xlen_t   pending_write_data,

    // entry array
    output logic       [   ROB_IDX_W-1:0]      read_idx,
    input  rob_entry_t [COMMIT_WIDTH-1:0]      slot_entry,
    input  logic       [COMMIT_WIDTH-1:0]      slot_done,
    input  logic       [COMMIT_WIDTH-1:0][4:0] slot_fflags,
    input  rob_event_t                         event_q,
    output logic                               event_clear,

    // csr file
    input  priv_e        priv,
    input  logic         tsr,
    input  logic         tw,
    input  logic         tvm,
    input  logic         irq_pending,
    input  logic  [ 4:0] irq_code,
    input  logic         wfi_wake,
    input  xlen_t        redirect_target,
    output logic  [11:0] trace_addr,
    input  xlen_t        trace_value,
    output logic         csr_write_valid,
    output logic  [11:0] csr_write_addr,
    output xlen_t        csr_write_data,
    output logic         csr_write_keep,
    output logic         trap_valid,
    output logic         trap_interrupt,
    output logic  [ 4:0] trap_code,
    output xlen_t        trap_tval,
    output xlen_t        trap_epc,
    output logic         xret_valid,
    output logic         xret_machine,
    output logic         commit_fs_dirty,
    output logic  [ 4:0] commit_fflags,
    output logic  [ 3:0] retired,

    dgf_commit_if.rob commit,
    dgf_flush_if.rob  flush,
    dgf_fence_if.rob  fence,
    dgf_trace_if.rob  trace
);

  typedef enum logic [2:0] {
    HEAD_IDLE,
    HEAD_ARM,
    HEAD_CSR_APPLY,
    HEAD_CSR_SETTLE,
    HEAD_CLEAN,
    HEAD_INVALIDATE,
    HEAD_SFENCE
  } head_state_e;

  head_state_e                    state;
  head_state_e                    state_next;
  rob_id_t                        tail;
  logic        [COMMIT_WIDTH-1:0] settled;

  // flush pipeline: decided, target known, driven
  logic                           flush_stage;
  logic                           flush_stage_from_csr;
  vaddr_t                         flush_stage_pc;
  logic                           flush_out;
  vaddr_t                         flush_out_pc;
  logic        [             2:0] flush_replay_stages;
  logic                           flush_target_stage;
  logic                           flush_target_from_csr;
  xlen_t                          flush_target;

  // the last non-canonical redirect, from the rob or a jump
  logic                           redirect_full_valid;
  xlen_t                          redirect_full;

  logic                           pending_valid;
  rob_id_t                        pending_rob;
  xlen_t                          pending_data;

  // head slots
  rob_id_t     [COMMIT_WIDTH-1:0] slot_id;
  logic        [COMMIT_WIDTH-1:0] present;
  logic        [COMMIT_WIDTH-1:0] event_here;
  logic        [COMMIT_WIDTH-1:0] head_only;
  logic        [COMMIT_WIDTH-1:0] plain_ready;
  logic                           pending_here;
  // the head slot's register fields are read through slot_entry with the others
  /* verilator lint_off UNUSEDSIGNAL */
  rob_entry_t                     entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      slot_id[k]     = rob_add(head, ROB_IDX_W'(k));
      present[k]     = settled[k];
      event_here[k]  = event_q.valid && (event_q.rob == slot_id[k]);
      head_only[k]   = (slot_entry[k].kind != KIND_PLAIN) || slot_entry[k].serialize;
      plain_ready[k] = present[k] && slot_done[k] && !event_here[k] && !head_only[k];
    end
  end

  assign entry        = slot_entry[0];
  assign pending_here = pending_valid && (pending_rob == head);

  // next pc of the head macro-op
  vaddr_t entry_next_pc;

  always_comb begin
    logic [VADDR_W-1:0] length;
    length = entry.rvc ? VADDR_W'(2) : VADDR_W'(4);
    if (entry.fused) length = length + (entry.rvc2 ? VADDR_W'(2) : VADDR_W'(4));
    entry_next_pc.addr    = entry.pc.addr + length;
    entry_next_pc.invalid = entry.pc.invalid;
  end

  // program counter and fault value of a trap at the head
  logic  entry_full_pc;
  xlen_t entry_epc;

  assign entry_full_pc = entry.pc.invalid && redirect_full_valid &&
                         (redirect_full[VADDR_W-1:0] == entry.pc.addr);
  assign entry_epc = entry_full_pc ? redirect_full : vaddr_sext(entry.pc);

  // head decisions
  logic   [COMMIT_WIDTH-1:0] commit_slot;
  logic                      take_trap;
  logic                      take_interrupt;
  logic   [             4:0] take_code;
  xlen_t                     take_tval;
  logic                      take_xret;
  logic                      flush_now;
  logic                      flush_from_csr;
  logic                      flush_replay;
  vaddr_t                    flush_pc;
  logic                      write_now;
  logic                      illegal_here;
  logic                      irq_allowed;
  logic                      csr_commit;

  // a store that committed last cycle is not yet counted by the store queue's empty flag
  logic                      sq_drained;

  assign sq_drained = fence.sq_empty && !(|(commit.valid & commit.store));

  always_comb begin
    unique case (entry.kind)
      KIND_MRET:   illegal_here = (priv != PRIV_M);
      KIND_SRET:   illegal_here = (priv == PRIV_U) || ((priv == PRIV_S) && tsr);
      KIND_WFI:    illegal_here = (priv == PRIV_U) || ((priv == PRIV_S) && tw);
      KIND_SFENCE: illegal_here = (priv == PRIV_U) || ((priv == PRIV_S) && tvm);
      default:     illegal_here = 1'b0;
    endcase
  end

  // A csr value or lsu side effect already sent holds the interrupt back. The lsu clears its
  // flag a cycle after the commit, so a commit last cycle ends the side effect here.
  assign irq_allowed = irq_pending && present[0] && !pending_here &&
                       !(fence.side_effect_pending && !commit.valid[0]) && (entry.kind != KIND_WFI);

  always_comb begin
    state_next     = state;
    commit_slot    = '0;
    take_trap      = 1'b0;
    take_interrupt = 1'b0;
    take_code      = '0;
    take_tval      = '0;
    take_xret      = 1'b0;
    flush_now      = 1'b0;
    flush_from_csr = 1'b0;
    flush_replay   = 1'b0;
    flush_pc       = entry_next_pc;
    write_now      = 1'b0;
    csr_commit     = 1'b0;

    unique case (state)
      HEAD_IDLE: begin
        if (irq_allowed) begin
          // drop head_valid for a cycle so the lsu starts nothing while the trap is pending
          state_next = HEAD_ARM;
        end else if (present[0] && event_here[0]) begin
          if (event_q.replay) begin
            flush_now    = 1'b1;
            flush_replay = 1'b1;
            flush_pc     = entry.pc;
          end else begin
            take_trap = 1'b1;
            take_code = event_q.cause;
            if (event_q.cause == EXC_ILLEGAL) take_tval = XLEN'(entry.insn);
            else if (entry_full_pc) take_tval = redirect_full;
            else take_tval = event_q.tval;
          end
        end else if (present[0] && head_only[0]) begin
          if (illegal_here) begin
            take_trap = 1'b1;
            take_code = EXC_ILLEGAL;
            take_tval = XLEN'(entry.insn);
          end else begin
            unique case (entry.kind)
              KIND_ECALL: begin
                take_trap = 1'b1;
                take_code = 5'(EXC_ECALL_U) + 5'(priv);
              end
              KIND_EBREAK: begin
                take_trap = 1'b1;
                take_code = EXC_BREAKPOINT;
                take_tval = entry_epc;
              end
              KIND_MRET, KIND_SRET: begin
                commit_slot[0] = 1'b1;
                take_xret      = 1'b1;
                flush_now      = 1'b1;
                flush_from_csr = 1'b1;
              end
              KIND_WFI: commit_slot[0] = wfi_wake;
              KIND_FENCE: commit_slot[0] = slot_done[0] && sq_drained;
              KIND_FENCE_I: begin
                if (slot_done[0] && sq_drained) state_next = HEAD_CLEAN;
              end
              KIND_SFENCE: begin
                if (slot_done[0] && pending_here && sq_drained) state_next = HEAD_SFENCE;
              end
              KIND_CSR: begin
                if (slot_done[0] && pending_here) begin
                  write_now  = 1'b1;
                  state_next = HEAD_CSR_APPLY;
                end else begin
                  commit_slot[0] = slot_done[0];
                end
              end
              default: commit_slot[0] = slot_done[0];
            endcase
          end
        end else begin
          commit_slot[0] = plain_ready[0];
          for (int k = 1; k < COMMIT_WIDTH; k++) begin
            commit_slot[k] = commit_slot[k-1] && plain_ready[k];
          end
        end
      end

      HEAD_ARM: begin
        state_next = HEAD_IDLE;
        if (irq_pending && present[0] && !fence.side_effect_pending) begin
          take_trap      = 1'b1;
          take_interrupt = 1'b1;
          take_code      = irq_code;
        end
      end

      HEAD_CSR_APPLY: state_next = HEAD_CSR_SETTLE;

      HEAD_CSR_SETTLE: begin
        commit_slot[0] = 1'b1;
        csr_commit     = 1'b1;
        flush_now      = 1'b1;
        state_next     = HEAD_IDLE;
      end

      HEAD_CLEAN: begin
        if (fence.dcache_clean_done) state_next = HEAD_INVALIDATE;
      end

      HEAD_INVALIDATE: begin
        if (fence.icache_invalidate_done) begin
          commit_slot[0] = 1'b1;
          flush_now      = 1'b1;
          state_next     = HEAD_IDLE;
        end
      end

      HEAD_SFENCE: begin
        if (fence.sfence_done) begin
          commit_slot[0] = 1'b1;
          flush_now      = 1'b1;
          state_next     = HEAD_IDLE;
        end
      end

      default: state_next = HEAD_IDLE;
    endcase

    if (take_trap) begin
      flush_now      = 1'b1;
      flush_from_csr = 1'b1;
      state_next     = HEAD_IDLE;
    end
  end

  // commit count and window movement
  logic    [ROB_IDX_W-1:0] alloc_count;
  rob_id_t                 head_next;
  logic                    squash_now;

  always_comb begin
    alloc_count = '0;
    for (int j = 0; j < RENAME_WIDTH; j++) begin
      alloc_count = alloc_count + ROB_IDX_W'(alloc_request[j]);
    end
    // commit slots fill from slot 0 without a gap, so the last one set gives the count
    head_next = head;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (commit_slot[k]) head_next = rob_add(head, ROB_IDX_W'(k + 1));
    end
  end

  assign window_closed = flush_now || flush_stage || flush_target_stage || flush_out;
  assign squash_now = mispredict && !window_closed && (rob_distance(head, mispredict_rob) < count);
  assign alloc_accept = !window_closed && !squash_now;
  assign squash_valid = squash_now;
  assign squash_rob = mispredict_rob;
  assign event_clear = flush_now;
  assign read_idx = head_next.idx;

  rob_id_t                       tail_next;
  rob_count_t                    count_next;
  rob_count_t                    remaining;
  logic       [COMMIT_WIDTH-1:0] settled_next;

  // the window left by a squash, for each number of commits in the same cycle
  rob_count_t [  COMMIT_WIDTH:0] squash_count;

  always_comb begin
    squash_count[0] = rob_distance(head, mispredict_rob) + 1'b1;
    for (int k = 1; k <= COMMIT_WIDTH; k++) begin
      squash_count[k] = rob_distance(rob_add(head, ROB_IDX_W'(k)), mispredict_rob) + 1'b1;
    end
  end

  always_comb begin
    remaining = count;
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (commit_slot[k]) remaining = count - rob_count_t'(k + 1);
    end
    tail_next  = tail;
    count_next = remaining;
    if (flush_now) begin
      tail_next  = head_next;
      count_next = '0;
    end else if (squash_now) begin
      tail_next  = rob_add(mispredict_rob, ROB_IDX_W'(1));
      count_next = squash_count[0];
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (commit_slot[k]) count_next = squash_count[k+1];
      end
    end else if (alloc_accept) begin
      tail_next  = rob_add(tail, alloc_count);
      count_next = remaining + rob_count_t'(alloc_count);
    end
  end

  // A head slot is settled once the array read of its entry has landed, so the entries allocated
  // this cycle are not. A squash cuts the settled slots back with the window.
  always_comb begin
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      settled_next[k] = !flush_now && (remaining > rob_count_t'(k)) &&
                        !(squash_now && (count_next <= rob_count_t'(k)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head    <= '0;
      tail    <= '0;
      count   <= '0;
      settled <= '0;
      state   <= HEAD_IDLE;
      free    <= rob_count_t'(ROB_DEPTH);
      for (int j = 0; j < RENAME_WIDTH; j++) next_id[j] <= rob_id_t'(j);
    end else begin
      head    <= head_next;
      tail    <= tail_next;
      count   <= count_next;
      settled <= settled_next;
      state   <= state_next;
      free    <= rob_count_t'(ROB_DEPTH) - count_next;
      for (int j = 0; j < RENAME_WIDTH; j++) next_id[j] <= rob_add(tail_next, ROB_IDX_W'(j));
    end
  end

  // value sent by the head csr or sfence micro-op
  logic pending_accept;

  assign pending_accept = pending_write_valid && !window_closed && (rob_distance(
      head, pending_write_rob
  ) < count);

  always_ff @(posedge clk) begin
    if (!rst_n || flush_now) begin
      pending_valid <= 1'b0;
    end else if (pending_accept) begin
      pending_valid <= 1'b1;
    end else if (commit_slot[0] && pending_here) begin
      pending_valid <= 1'b0;
    end
    if (pending_accept) begin
      pending_rob  <= pending_write_rob;
      pending_data <= pending_write_data;
    end
  end

  // requests to the csr file, applied next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr_write_valid <= 1'b0;
      trap_valid      <= 1'b0;
      xret_valid      <= 1'b0;
      commit_fs_dirty <= 1'b0;
      commit_fflags   <= '0;
      retired         <= '0;
    end else begin
      csr_write_valid <= write_now;
      trap_valid      <= take_trap;
      xret_valid      <= take_xret;
      commit_fs_dirty <= 1'b0;
      commit_fflags   <= '0;
      retired         <= '0;
      for (int k = 0; k < COMMIT_WIDTH; k++) begin
        if (commit_slot[k]) begin
          if (slot_entry[k].rd_fp || (slot_fflags[k] != '0)) commit_fs_dirty <= 1'b1;
        end
      end
      commit_fflags <= (commit_slot[0] ? slot_fflags[0] : 5'b0) |
                       (commit_slot[1] ? slot_fflags[1] : 5'b0) |
                       (commit_slot[2] ? slot_fflags[2] : 5'b0) |
                       (commit_slot[3] ? slot_fflags[3] : 5'b0);
      // a write to minstret replaces the count of its own instruction
      if (!(csr_commit && (entry.insn[31:20] == CSR_MINSTRET))) begin
        retired <= 4'(commit_slot[0]) + 4'(commit_slot[0] && slot_entry[0].fused) +
                   4'(commit_slot[1]) + 4'(commit_slot[1] && slot_entry[1].fused) +
                   4'(commit_slot[2]) + 4'(commit_slot[2] && slot_entry[2].fused) +
                   4'(commit_slot[3]) + 4'(commit_slot[3] && slot_entry[3].fused);
      end
    end
    csr_write_addr <= entry.insn[31:20];
    csr_write_data <= pending_data;
    // csrrs, csrrc and their immediate forms write a value derived from the one they read
    csr_write_keep <= entry.insn[13];
    trap_interrupt <= take_interrupt;
    trap_code      <= take_code;
    trap_tval      <= take_tval;
    trap_epc       <= entry_epc;
    xret_machine   <= (entry.kind == KIND_MRET);
  end

  assign trace_addr = entry.insn[31:20];

  // flush
  // the trap target is a 64-bit add in the csr file, so it gets a cycle of its own before the
  // canonical check
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_stage         <= 1'b0;
      flush_target_stage  <= 1'b0;
      flush_out           <= 1'b0;
      flush_replay_stages <= '0;
      redirect_full_valid <= 1'b0;
    end else begin
      flush_replay_stages <= {flush_replay_stages[1:0], flush_replay && flush_now};
      flush_stage         <= flush_now;
      flush_target_stage  <= flush_stage;
      flush_out           <= flush_target_stage;
      if (flush_target_stage && flush_target_from_csr) begin
        redirect_full_valid <= vaddr_from_full(flush_target).invalid;
      end else if (jump_full_valid) begin
        redirect_full_valid <= 1'b1;
      end else if (squash_now) begin
        redirect_full_valid <= 1'b0;
      end
    end
    flush_stage_from_csr  <= flush_from_csr;
    flush_stage_pc        <= flush_pc;
    flush_target_from_csr <= flush_stage_from_csr;
    flush_target          <= flush_stage_from_csr ? redirect_target : vaddr_sext(flush_stage_pc);
    flush_out_pc          <= vaddr_from_full(flush_target);
    if (flush_target_stage && flush_target_from_csr) redirect_full <= flush_target;
    else if (jump_full_valid) redirect_full <= jump_full;
  end

  assign flush.valid = flush_out;
  assign flush.pc    = flush_out_pc;
  assign flush.replay = flush_replay_stages[2];

  // fences
  logic               sfence_vaddr_valid;
  logic [VADDR_W-1:0] sfence_vaddr;

  always_ff @(posedge clk) begin
    if (state_next == HEAD_SFENCE && state != HEAD_SFENCE) begin
      sfence_vaddr_valid <= (entry.insn[19:15] != 5'd0);
      sfence_vaddr       <= pending_data[VADDR_W-1:0];
    end
  end

  logic clear_reservation;

  always_ff @(posedge clk) begin
    if (!rst_n) clear_reservation <= 1'b0;
    else clear_reservation <= take_trap;
  end

  assign fence.dcache_clean_request      = (state == HEAD_CLEAN);
  assign fence.icache_invalidate_request = (state == HEAD_INVALIDATE);
  assign fence.sfence_request            = (state == HEAD_SFENCE);
  assign fence.sfence_vaddr_valid        = sfence_vaddr_valid;
  assign fence.sfence_vaddr              = sfence_vaddr;
  // the asid is not carried by the sfence micro-op, so every address space is flushed
  assign fence.sfence_asid_valid         = 1'b0;
  assign fence.sfence_asid               = '0;
  assign fence.clear_reservation         = clear_reservation;

  // commit and trace, registered
  logic head_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit.valid     <= '0;
      trace.valid      <= '0;
      trace.trap_valid <= 1'b0;
      head_valid       <= 1'b0;
    end else begin
      commit.valid     <= commit_slot;
      trace.valid      <= commit_slot;
      trace.trap_valid <= take_trap;
      head_valid       <= (count_next != '0) && (state_next != HEAD_ARM);
    end
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      commit.rd_valid[k] <= slot_entry[k].rd_valid;
      commit.rd_fp[k]    <= slot_entry[k].rd_fp;
      commit.rd[k]       <= slot_entry[k].rd;
      commit.pdst[k]     <= slot_entry[k].pdst;
      commit.old_pdst[k] <= slot_entry[k].old_pdst;
      commit.load[k]     <= slot_entry[k].load;
      commit.store[k]    <= slot_entry[k].store;
      commit.record[k]   <= slot_entry[k].record;
      trace.pc[k]        <= vaddr_sext(slot_entry[k].pc);
      trace.insn[k]      <= slot_entry[k].insn;
      trace.fused[k]     <= slot_entry[k].fused;
      trace.insn2[k]     <= slot_entry[k].insn2;
      trace.rd_valid[k]  <= slot_entry[k].rd_valid;
      trace.rd_fp[k]     <= slot_entry[k].rd_fp;
      trace.rd[k]        <= slot_entry[k].rd;
      trace.pdst[k]      <= slot_entry[k].pdst;
      trace.csr_valid[k] <= (k == 0) && csr_commit;
      trace.csr_addr[k]  <= slot_entry[k].insn[31:20];
      trace.csr_value[k] <= trace_value;
    end
    trace.trap_interrupt <= take_interrupt;
    trace.trap_cause     <= {take_interrupt, 58'b0, take_code};
    trace.trap_tval      <= take_tval;
    trace.trap_epc       <= entry_epc;
    trace.trap_insn      <= take_interrupt ? 32'b0 : entry.insn;
  end

  assign commit.head_valid = head_valid;
  assign commit.head       = head;

endmodule
