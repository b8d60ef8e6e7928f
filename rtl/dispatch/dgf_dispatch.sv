// dispatch writes the queues, the rob and the lsq in the cycle a macro-op
// leaves rename; its only state counts slots
module dgf_dispatch
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,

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
  localparam int unsigned SteerCases = 4;

  typedef logic [2:0] count_t;
  // bit k is set when a count exceeds k
  typedef logic [Width-1:0] level_t;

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
  logic [1:0] steer;

  // fit of each prefix: everything but the alu queues, then each steering case
  logic [Width-1:0] base_fits;
  level_t [Width-1:0] alu_levels;
  level_t [Width-1:0] branch_levels;
  logic [SteerCases-1:0][Width-1:0] case_take;

  // slot accounting
  logic [Width-1:0] rob_fit;
  logic [Width-1:0] lq_fit;
  logic [Width-1:0] sq_fit;
  logic [Pipes-1:0][Width-1:0] queue_fit;
  logic [SteerCases-1:0][Width-1:0] case_low_fit;
  logic [SteerCases-1:0][Width-1:0] case_high_fit;
  logic [SteerCases-1:0][Width-1:0] case_alubr_fit;
  slot_class_e [Width-1:0] stop_reason;
  logic refill;
  logic [Width-1:0] counted_valid;
  logic [Width-1:0] counted_take;
  logic counted_kill;
  slot_class_e [Width-1:0] counted_reason;
  slot_class_e counted_gap;
  slot_class_e stop_class;
  slot_class_e [Width-1:0] slot_class;
  logic held;
  slot_class_e held_class;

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
      no_uop[slot] = renamed.steer[slot].no_uop;
      is_load[slot] = renamed.steer[slot].load;
      is_store[slot] = renamed.steer[slot].store;
      target[slot] = renamed.steer[slot].pipe;
      is_alu[slot] = renamed.steer[slot].alu;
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

  // the longest prefix whose micro-ops and entries all fit. each prefix is
  // counted on its own from one-bit flags, as thermometer codes that meet
  // limits decoded straight from the inputs. the alu queues are checked for
  // all four steering cases at once, and the queue occupancy picks one late
  // in the cycle.
  // a user flagged in doubles counts twice
  function automatic level_t prefix_level(logic [Width-1:0] users, logic [Width-1:0] doubles,
                                          int last);
    logic [Width-1:0] mask;
    int total;
    level_t level;
    mask  = Width'((1 << (last + 1)) - 1);
    total = $countones(users & mask) + $countones(users & doubles & mask);
    for (int count = 0; count < Width; count++) begin
      level[count] = total > count;
    end
    return level;
  endfunction

  function automatic logic queue_fits(logic [2:0] level, logic [3:0] free);
    return !level[2] && (!level[1] || free > 4'd1) && (!level[0] || free != 4'd0);
  endfunction

  function automatic logic entries_fit(level_t level, logic [6:0] free);
    logic fits;
    fits = 1'b1;
    for (int count = 0; count < Width; count++) begin
      if (level[count] && free <= 7'(count)) fits = 1'b0;
    end
    return fits;
  endfunction

  always_comb begin
    logic [Pipes-1:0][Width-1:0] users;
    logic [Width-1:0] issued;
    logic [Width-1:0] loads;
    logic [Width-1:0] stores;
    logic [Width-1:0] alus;
    users  = '0;
    issued = '0;
    loads  = '0;
    stores = '0;
    alus   = '0;
    for (int slot = 0; slot < Width; slot++) begin
      issued[slot] = renamed.valid[slot] && !no_uop[slot];
      loads[slot] = renamed.valid[slot] && is_load[slot];
      stores[slot] = renamed.valid[slot] && is_store[slot];
      alus[slot] = renamed.valid[slot] && is_alu[slot];
      users[target[slot]][slot] = issued[slot] && !is_alu[slot];
    end
    for (int slot = 0; slot < Width; slot++) begin
      logic [Width-1:0] prefix;
      logic [3:0] uops;
      logic rob_fits;
      logic lq_fits;
      logic sq_fits;
      logic fits;
      prefix = Width'((1 << (slot + 1)) - 1);
      uops = 4'($countones(issued & prefix)) + 4'($countones(stores & prefix));
      rob_fits = (ROB_IDX_W + 1)'(slot + 1) <= rob_alloc.free;
      lq_fits = entries_fit(prefix_level(loads, '0, slot), 7'(lsq_alloc.lq_free));
      sq_fits = entries_fit(prefix_level(stores, '0, slot), 7'(lsq_alloc.sq_free));
      fits = renamed.valid[slot] && !killed[slot] && uops <= 4'(DISPATCH_UOPS) && rob_fits &&
          lq_fits && sq_fits;
      rob_fit[slot] = rob_fits;
      lq_fit[slot] = lq_fits;
      sq_fit[slot] = sq_fits;
      queue_fit[PIPE_ALU0][slot] = 1'b1;
      queue_fit[PIPE_ALU1][slot] = 1'b1;
      queue_fit[PIPE_ALUBR][slot] = 1'b1;
      for (int pipe = int'(PIPE_MULDIV); pipe < Pipes; pipe++) begin
        logic [2:0] level;
        level = 3'(prefix_level(users[pipe], stores, slot));
        queue_fit[pipe][slot] = queue_fits(level, dispatch.free[pipe]);
        if (!queue_fit[pipe][slot]) fits = 1'b0;
      end
      base_fits[slot] = fits;
      alu_levels[slot] = prefix_level(alus, '0, slot);
      branch_levels[slot] = prefix_level(users[PIPE_ALUBR], '0, slot);
    end
  end

  // lsq ids of each macro-op
  always_comb begin
    count_t loads;
    count_t stores;
    loads  = '0;
    stores = '0;
    for (int slot = 0; slot < Width; slot++) begin
      loads_before[slot] = loads;
      stores_before[slot] = stores;
      loads = loads + count_t'(renamed.valid[slot] && is_load[slot]);
      stores = stores + count_t'(renamed.valid[slot] && is_store[slot]);
    end
  end

  always_comb begin
    for (int steer_case = 0; steer_case < SteerCases; steer_case++) begin
      logic first;
      pipe_e low;
      pipe_e high;
      logic fits;
      level_t alus;
      logic [2:0] branches;
      logic [2:0] low_level;
      logic [2:0] high_level;
      logic [2:0] alubr_level;
      logic low_fits;
      logic high_fits;
      logic alubr_fits;
      first = steer_case[1];
      low   = steer_case[0] ? PIPE_ALU1 : PIPE_ALU0;
      high  = steer_case[0] ? PIPE_ALU0 : PIPE_ALU1;
      fits  = 1'b1;
      for (int slot = 0; slot < Width; slot++) begin
        alus = alu_levels[slot];
        branches = branch_levels[slot][2:0];
        if (first) begin
          // alu-br takes the first alu micro-op, the emptier twin the second and fourth
          alubr_level = alus[0] ? {branches[1:0], 1'b1} : branches;
          low_level   = {1'b0, alus[3], alus[1]};
          high_level  = {2'b00, alus[2]};
        end else begin
          alubr_level = branches;
          low_level   = {1'b0, alus[2], alus[0]};
          high_level  = {1'b0, alus[3], alus[1]};
        end
        low_fits   = queue_fits(low_level, dispatch.free[low]);
        high_fits  = queue_fits(high_level, dispatch.free[high]);
        alubr_fits = queue_fits(alubr_level, dispatch.free[PIPE_ALUBR]);
        if (!base_fits[slot] || !low_fits || !high_fits || !alubr_fits) begin
          fits = 1'b0;
        end
        case_take[steer_case][slot] = fits;
        case_low_fit[steer_case][slot] = low_fits;
        case_high_fit[steer_case][slot] = high_fits;
        case_alubr_fit[steer_case][slot] = alubr_fits;
      end
    end
  end

  assign steer = {alubr_first, alu_low == PIPE_ALU1};
  assign take  = case_take[steer];

  always_comb begin
    renamed.taken = '0;
    for (int slot = 0; slot < Width; slot++) begin
      renamed.taken = renamed.taken + 3'(take[slot]);
    end
  end

  // Each slot is counted once a cycle. A killed group counts as filled. A slot that does not fit
  // takes the class of the first resource that stopped the group, checked in the order below. An
  // empty slot behind a group that dispatch split last cycle keeps that cycle's class; any other
  // empty slot takes the class that rename gives its gap. The classes are formed a cycle after
  // the slots, from registered take and fit results, to keep them off the queue write paths.
  always_comb begin
    logic [Pipes-1:0][Width-1:0] fit;
    fit = queue_fit;
    fit[PIPE_ALU0] = steer[0] ? case_high_fit[steer] : case_low_fit[steer];
    fit[PIPE_ALU1] = steer[0] ? case_low_fit[steer] : case_high_fit[steer];
    fit[PIPE_ALUBR] = case_alubr_fit[steer];
    for (int slot = 0; slot < Width; slot++) begin
      // the micro-op limit binds only behind a second store, which the st queue refuses first
      stop_reason[slot] = SLOT_ST;
      for (int pipe = Pipes - 1; pipe >= 0; pipe--) begin
        if (!fit[pipe][slot]) stop_reason[slot] = slot_class_e'(5'(int'(SLOT_ALU0) + pipe));
      end
      if (!sq_fit[slot]) stop_reason[slot] = SLOT_SQ;
      if (!lq_fit[slot]) stop_reason[slot] = SLOT_LQ;
      if (!rob_fit[slot]) stop_reason[slot] = SLOT_ROB;
    end
  end

  // a redirect opens a refill that the next group to reach dispatch ends
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill         <= 1'b0;
      counted_valid  <= '0;
      counted_take   <= '0;
      counted_kill   <= 1'b0;
      for (int slot = 0; slot < Width; slot++) counted_reason[slot] <= SLOT_ST;
      counted_gap    <= SLOT_EMPTY;
    end else begin
      if (kill) refill <= 1'b1;
      else if (renamed.valid[0]) refill <= 1'b0;
      counted_valid  <= renamed.valid;
      counted_take   <= take;
      counted_kill   <= kill;
      counted_reason <= stop_reason;
      counted_gap    <= (refill && renamed.gap == SLOT_EMPTY) ? SLOT_EMPTY_REDIRECT : renamed.gap;
    end
  end

  always_comb begin
    stop_class = SLOT_ST;
    for (int slot = Width - 1; slot >= 0; slot--) begin
      if (counted_valid[slot] && !counted_take[slot]) stop_class = counted_reason[slot];
    end
    for (int slot = 0; slot < Width; slot++) begin
      if (counted_valid[slot]) begin
        slot_class[slot] = (counted_take[slot] || counted_kill) ? SLOT_FILLED : stop_class;
      end else if (held) begin
        slot_class[slot] = held_class;
      end else begin
        slot_class[slot] = counted_gap;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held         <= 1'b0;
      held_class   <= SLOT_EMPTY;
      events.slots <= '0;
    end else begin
      held       <= !counted_kill && ((counted_valid & ~counted_take) != '0);
      held_class <= stop_class;
      for (int class_index = 0; class_index < SLOT_CLASSES; class_index++) begin
        logic [2:0] count;
        count = '0;
        for (int slot = 0; slot < Width; slot++) begin
          count = count + 3'(slot_class[slot] == slot_class_e'(class_index));
        end
        events.slots[class_index] <= count;
      end
    end
  end

  assign events.dispatch_stall = !kill && renamed.valid[0] && !take[0];
  assign events.rob_full = events.dispatch_stall && (rob_alloc.free == '0);
  assign events.lsq_full = events.dispatch_stall &&
      ((is_load[0] && (lsq_alloc.lq_free == '0)) || (is_store[0] && (lsq_alloc.sq_free == '0)));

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

  // queue slots in program order; a store fills both slots of the st queue.
  // slots are chosen without waiting for the fit, and only the valid bits
  // depend on it. a third micro-op for one queue never fits, so it is left out.
  always_comb begin
    slot_valid  = '0;
    slot_select = '0;
    for (int slot = 0; slot < Width; slot++) begin
      if (renamed.valid[slot] && !no_uop[slot] && !slot_valid[target[slot]][1]) begin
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
          dispatch.valid[pipe][write] = (slot_select[pipe][0] & take) != '0;
        end else begin
          for (int slot = write; slot < Width; slot++) begin
            if (slot_select[pipe][write][slot]) uop = uop | pipe_fields(base[slot], pipe);
          end
          dispatch.valid[pipe][write] = (slot_select[pipe][write] & take) != '0;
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
