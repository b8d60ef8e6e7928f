// dispatch holds no state: it writes the queues, the rob and the lsq in the
// cycle a macro-op leaves rename
module dgf_dispatch
  import dgf_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk,
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    dgf_renamed_if.sink       renamed,
    dgf_dispatch_if.dispatch  dispatch,
    dgf_rob_alloc_if.dispatch rob_alloc,
    dgf_lsq_alloc_if.dispatch lsq_alloc,
    dgf_ready_if.sink         ready,
    dgf_branch_if.sink        branch,
    dgf_flush_if.sink         flush,
    dgf_event_if.dispatch     events
);

  localparam int unsigned Width = RENAME_WIDTH;
  localparam int unsigned Pipes = NUM_PIPES;
  localparam int unsigned Writes = QUEUE_WRITES;

  typedef logic [2:0] count_t;

  logic kill;
  brmask_t branch_clear;
  logic [Width-1:0] killed;

  // per macro-op
  logic [Width-1:0] no_uop;
  logic [Width-1:0] is_alu;
  logic [Width-1:0] is_load;
  logic [Width-1:0] is_store;
  pipe_e [Width-1:0] target;
  logic [Width-1:0] take;
  count_t [Width-1:0] loads_before;
  count_t [Width-1:0] stores_before;
  uop_t [Width-1:0] base;

  // alu balancing
  pipe_e alu_low;
  pipe_e alu_high;
  logic alubr_first;

  // queue slots
  logic [Pipes-1:0][Writes-1:0] slot_valid;
  logic [Pipes-1:0][Writes-1:0][Width-1:0] slot_select;

  assign kill = flush.valid || (branch.valid && branch.mispredict);
  assign branch_clear = branch.valid ? brmask_t'(1) << branch.tag : '0;

  // the same cycle's wakeups and cancels; a cancel wins
  function automatic logic woken(preg_t preg, logic fp, logic ready_in);
    logic set;
    logic reset;
    set   = ready_in;
    reset = 1'b0;
    for (int wake = 0; wake < ready.IntWakes; wake++) begin
      if (!fp && ready.int_wake_valid[wake] && ready.int_wake_pdst[wake] == preg) set = 1'b1;
    end
    for (int wake = 0; wake < ready.FpWakes; wake++) begin
      if (fp && ready.fp_wake_valid[wake] && ready.fp_wake_pdst[wake] == preg) set = 1'b1;
    end
    for (int cancel = 0; cancel < ready.Cancels; cancel++) begin
      if (ready.cancel_valid[cancel] && ready.cancel_fp[cancel] == fp &&
          ready.cancel_pdst[cancel] == preg) begin
        reset = 1'b1;
      end
    end
    return (!fp && preg == '0) || (set && !reset);
  endfunction

  // classify
  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      killed[slot] = kill;
      no_uop[slot] = renamed.op[slot].m.f.zero_idiom || renamed.op[slot].m.fault.valid || renamed.op[slot].m.f.fu == FU_NONE ||
          (renamed.op[slot].m.f.fu == FU_SYSTEM && renamed.op[slot].m.f.op != 6'(SYS_SFENCE_VMA));
      is_alu[slot] = !no_uop[slot] && renamed.op[slot].m.f.fu == FU_ALU;
      is_load[slot] = !no_uop[slot] && (renamed.op[slot].m.f.fu == FU_LOAD ||
                                        (renamed.op[slot].m.f.fu == FU_AMO && renamed.op[slot].m.f.op == 6'(AMO_LR)));
      is_store[slot] = !no_uop[slot] && (renamed.op[slot].m.f.fu == FU_STORE ||
                                         (renamed.op[slot].m.f.fu == FU_AMO && renamed.op[slot].m.f.op != 6'(AMO_LR)));
      case (renamed.op[slot].m.f.fu)
        FU_BRANCH, FU_CSR, FU_SYSTEM: target[slot] = PIPE_ALUBR;
        FU_MUL, FU_DIV, FU_I2F: target[slot] = PIPE_MULDIV;
        FU_LOAD, FU_STORE, FU_AMO: target[slot] = is_load[slot] ? PIPE_LD : PIPE_ST;
        FU_FMA: target[slot] = PIPE_FP0;
        FU_FADD, FU_FMISC, FU_FCVT, FU_FDIV: target[slot] = PIPE_FP1;
        default: target[slot] = PIPE_ALU0;
      endcase
    end

    // twins alternate from the emptier one; alu-br leads only when both twins are fuller
    alu_low = (dispatch.used[PIPE_ALU1] < dispatch.used[PIPE_ALU0]) ? PIPE_ALU1 : PIPE_ALU0;
    alu_high = (alu_low == PIPE_ALU0) ? PIPE_ALU1 : PIPE_ALU0;
    alubr_first = (dispatch.used[PIPE_ALUBR] < dispatch.used[PIPE_ALU0]) &&
        (dispatch.used[PIPE_ALUBR] < dispatch.used[PIPE_ALU1]);
    begin
      count_t alus;
      alus = '0;
      for (int slot = 0; slot < Width; slot++) begin
        if (renamed.valid[slot] && is_alu[slot]) begin
          if (alubr_first) begin
            case (alus)
              3'd0: target[slot] = PIPE_ALUBR;
              3'd2: target[slot] = alu_high;
              default: target[slot] = alu_low;
            endcase
          end else begin
            target[slot] = alus[0] ? alu_high : alu_low;
          end
          alus = alus + 1'b1;
        end
      end
    end
  end

  // the longest prefix whose micro-ops and entries all fit
  always_comb begin
    count_t [Pipes-1:0] used_slots;
    logic [3:0] uops;
    count_t loads;
    count_t stores;
    logic fits;
    used_slots = '0;
    uops = '0;
    loads = '0;
    stores = '0;
    fits = 1'b1;
    for (int slot = 0; slot < Width; slot++) begin
      loads_before[slot]  = loads;
      stores_before[slot] = stores;
      if (renamed.valid[slot] && !no_uop[slot]) begin
        if (is_store[slot]) begin
          used_slots[target[slot]] = used_slots[target[slot]] + 3'd2;
          uops = uops + 4'd2;
        end else begin
          used_slots[target[slot]] = used_slots[target[slot]] + 3'd1;
          uops = uops + 4'd1;
        end
      end
      loads  = loads + count_t'(renamed.valid[slot] && is_load[slot]);
      stores = stores + count_t'(renamed.valid[slot] && is_store[slot]);
      if (!renamed.valid[slot] || killed[slot] || uops > 4'(DISPATCH_UOPS) ||
          (ROB_IDX_W + 1)'(slot + 1) > rob_alloc.free ||
          (LQ_IDX_W + 1)'(loads) > lsq_alloc.lq_free ||
          (SQ_IDX_W + 1)'(stores) > lsq_alloc.sq_free) begin
        fits = 1'b0;
      end
      for (int pipe = 0; pipe < Pipes; pipe++) begin
        if (used_slots[pipe] > 3'(Writes) || 4'(used_slots[pipe]) > dispatch.free[pipe]) begin
          fits = 1'b0;
        end
      end
      take[slot] = fits;
    end
  end

  always_comb begin
    renamed.taken = '0;
    for (int slot = 0; slot < Width; slot++) begin
      renamed.taken = renamed.taken + 3'(take[slot]);
    end
  end

  assign events.dispatch_stall = !kill && renamed.valid[0] && !take[0];

  // the micro-op fields shared by every part
  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      base[slot] = '0;
      base[slot].f = renamed.op[slot].m.f;
      base[slot].part = UOP_MAIN;
      base[slot].pipe = target[slot];
      base[slot].pc = renamed.op[slot].m.pc;
      base[slot].pred = renamed.op[slot].m.pred;
      base[slot].psrc1 = renamed.op[slot].psrc1;
      base[slot].psrc1_valid = renamed.op[slot].m.rs1_valid;
      base[slot].psrc1_fp = renamed.op[slot].m.rs1_fp;
      base[slot].psrc1_ready = woken(
        renamed.op[slot].psrc1,
        renamed.op[slot].m.rs1_valid && renamed.op[slot].m.rs1_fp,
        renamed.op[slot].psrc1_ready
      );
      base[slot].psrc2 = renamed.op[slot].psrc2;
      base[slot].psrc2_valid = renamed.op[slot].m.rs2_valid;
      base[slot].psrc2_fp = renamed.op[slot].m.rs2_fp;
      base[slot].psrc2_ready = woken(
        renamed.op[slot].psrc2,
        renamed.op[slot].m.rs2_valid && renamed.op[slot].m.rs2_fp,
        renamed.op[slot].psrc2_ready
      );
      base[slot].psrc3 = renamed.op[slot].psrc3;
      base[slot].psrc3_valid = renamed.op[slot].m.rs3_valid;
      base[slot].psrc3_ready =
          woken(renamed.op[slot].psrc3, renamed.op[slot].m.rs3_valid, renamed.op[slot].psrc3_ready);
      base[slot].pdst = renamed.op[slot].pdst;
      base[slot].pdst_valid = renamed.op[slot].m.rd_valid && (renamed.op[slot].m.rd_fp || renamed.op[slot].pdst != '0);
      base[slot].pdst_fp = renamed.op[slot].m.rd_fp;
      base[slot].rob = rob_alloc.next_id[slot];
      base[slot].lq = lsq_alloc.next_lq[loads_before[slot][1:0]];
      base[slot].sq = lsq_alloc.next_sq[stores_before[slot][1:0]];
      base[slot].brmask = renamed.op[slot].brmask & ~branch_clear;
      base[slot].brtag_valid = renamed.op[slot].brtag_valid;
      base[slot].brtag = renamed.op[slot].brtag;
    end
  end

  // fields a pipe never reads are left zero, which keeps the queue write buses narrow
  function automatic uop_t pipe_fields(uop_t uop, int pipe);
    uop_t result;
    logic integer_pipe;
    logic fp_pipe;
    logic memory_pipe;
    integer_pipe = pipe == int'(PIPE_ALU0) || pipe == int'(PIPE_ALU1) || pipe == int'(PIPE_ALUBR);
    fp_pipe = pipe == int'(PIPE_FP0) || pipe == int'(PIPE_FP1);
    memory_pipe = pipe == int'(PIPE_LD) || pipe == int'(PIPE_ST);
    result = uop;
    result.pipe = pipe_e'(pipe);
    if (pipe != int'(PIPE_ALUBR)) begin
      result.pred        = '0;
      result.f.br_cond   = BR_EQ;
      result.f.br_offset = '0;
      result.f.csr_addr  = '0;
      result.f.rvc       = 1'b0;
      result.f.rvc2      = 1'b0;
      result.brtag_valid = 1'b0;
      result.brtag       = '0;
    end
    if (!integer_pipe && !memory_pipe) begin
      result.pc = '0;
    end
    // conversions keep their integer type and source format in imm[2:0]
    if (pipe == int'(PIPE_MULDIV) || fp_pipe) begin
      result.f.imm[31:3] = '0;
    end
    if (!memory_pipe) begin
      result.f.mem_size     = SIZE_B;
      result.f.mem_unsigned = 1'b0;
    end
    if (integer_pipe || memory_pipe) begin
      result.f.fp_fmt = FMT_S;
      result.f.rm     = '0;
    end
    if (!integer_pipe) begin
      result.f.fuse = FUSE_NONE;
    end
    if (pipe != int'(PIPE_FP0)) begin
      result.psrc3       = '0;
      result.psrc3_valid = 1'b0;
      result.psrc3_ready = 1'b1;
    end
    return result;
  endfunction

  // queue slots in program order; a store fills both slots of the st queue
  always_comb begin
    slot_valid  = '0;
    slot_select = '0;
    for (int slot = 0; slot < Width; slot++) begin
      if (take[slot] && !no_uop[slot]) begin
        if (slot_valid[target[slot]][0]) begin
          slot_valid[target[slot]][1]        = 1'b1;
          slot_select[target[slot]][1][slot] = 1'b1;
        end else begin
          slot_valid[target[slot]][0]        = 1'b1;
          slot_select[target[slot]][0][slot] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int pipe = 0; pipe < Pipes; pipe++) begin
      for (int write = 0; write < Writes; write++) begin
        uop_t uop;
        uop = '0;
        if (pipe == int'(PIPE_ST)) begin
          // sta takes the base and the result, std the data
          for (int slot = 0; slot < Width; slot++) begin
            if (slot_select[pipe][0][slot]) uop = uop | pipe_fields(base[slot], pipe);
          end
          if (write == 0) begin
            uop.part        = UOP_STA;
            uop.psrc2_valid = 1'b0;
            uop.psrc2_ready = 1'b1;
          end else begin
            uop.part        = UOP_STD;
            uop.psrc1_valid = 1'b0;
            uop.psrc1_ready = 1'b1;
            uop.pdst_valid  = 1'b0;
          end
          dispatch.valid[pipe][write] = slot_valid[pipe][0];
        end else begin
          for (int slot = write; slot < Width; slot++) begin
            if (slot_select[pipe][write][slot]) uop = uop | pipe_fields(base[slot], pipe);
          end
          dispatch.valid[pipe][write] = slot_valid[pipe][write];
        end
        dispatch.uop[pipe][write] = uop;
      end
    end
  end

  // rob and lsq allocation
  always_comb begin
    for (int slot = 0; slot < Width; slot++) begin
      rob_alloc.valid[slot]    = take[slot];
      rob_alloc.op[slot]       = renamed.op[slot];
      rob_alloc.lq[slot]       = lsq_alloc.next_lq[loads_before[slot][1:0]];
      rob_alloc.sq[slot]       = lsq_alloc.next_sq[stores_before[slot][1:0]];
      rob_alloc.complete[slot] = no_uop[slot];
      lsq_alloc.ld_valid[slot] = take[slot] && is_load[slot];
      lsq_alloc.st_valid[slot] = take[slot] && is_store[slot];
      lsq_alloc.op[slot]       = renamed.op[slot];
      lsq_alloc.rob[slot]      = rob_alloc.next_id[slot];
    end
  end

endmodule
