module tb_dispatch #(
    parameter int unsigned CYCLES = 20000
);
  import dgf_pkg::*;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  dgf_renamed_if renamed ();
  dgf_dispatch_if dispatch ();
  dgf_rob_alloc_if rob_alloc ();
  dgf_lsq_alloc_if lsq_alloc ();
  dgf_ready_if ready ();
  dgf_branch_if branch ();
  dgf_flush_if flush ();
  dgf_event_if events ();

  dgf_dispatch dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .renamed  (renamed.sink),
      .dispatch (dispatch.dispatch),
      .rob_alloc(rob_alloc.dispatch),
      .lsq_alloc(lsq_alloc.dispatch),
      .ready    (ready.sink),
      .branch   (branch.sink),
      .flush    (flush.sink),
      .events   (events.dispatch)
  );

  int errors = 0;
  int cycle = 0;
  int taken_total = 0;
  int partial = 0;
  int stores = 0;
  int alubr_overflow = 0;
  int queue_limit = 0;

  // slot accounting: the classes expected two cycles later, and the state behind them
  int expected_slots[SLOT_CLASSES];
  int expected_later[SLOT_CLASSES];
  int expected_known = 0;
  bit model_refill = 0;
  bit model_held = 0;
  slot_class_e model_held_class = SLOT_EMPTY;
  int class_seen[SLOT_CLASSES];

  localparam slot_class_e Gaps[6] = '{
      SLOT_EMPTY,
      SLOT_EMPTY_REDIRECT,
      SLOT_REGISTERS,
      SLOT_CHECKPOINTS,
      SLOT_RECORDS,
      SLOT_FP0
  };

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  function automatic renamed_op_t random_op(int id);
    renamed_op_t op;
    op = '0;
    op.m.pc.addr = VADDR_W'(id);
    case ($urandom_range(
        11
    ))
      0, 1, 2, 3: op.m.f.fu = FU_ALU;
      4: op.m.f.fu = FU_BRANCH;
      5: op.m.f.fu = ($urandom_range(1) != 0) ? FU_MUL : FU_I2F;
      6: op.m.f.fu = FU_LOAD;
      7: op.m.f.fu = FU_STORE;
      8: op.m.f.fu = FU_AMO;
      9: op.m.f.fu = ($urandom_range(1) != 0) ? FU_FMA : FU_FADD;
      10: op.m.f.fu = ($urandom_range(1) != 0) ? FU_SYSTEM : FU_NONE;
      default: op.m.f.fu = ($urandom_range(1) != 0) ? FU_CSR : FU_ALU;
    endcase
    op.m.f.op = 6'($urandom_range(10));
    op.m.f.zero_idiom = op.m.f.fu == FU_ALU && $urandom_range(9) == 0;
    op.m.fault.valid = $urandom_range(29) == 0;
    op.m.rs1_valid = 1;
    op.m.rs2_valid = $urandom_range(1);
    op.m.rd_valid = $urandom_range(3) != 0;
    op.m.rd_fp = op.m.f.fu inside {FU_FMA, FU_FADD, FU_I2F};
    op.psrc1 = preg_t'($urandom_range(143));
    op.psrc2 = preg_t'($urandom_range(143));
    op.pdst = preg_t'($urandom_range(143, 1));
    op.psrc1_ready = $urandom_range(1);
    op.psrc2_ready = $urandom_range(1);
    op.brmask = brmask_t'($urandom);
    return op;
  endfunction

  // rename's classes of each op, which dispatch takes as given
  function automatic steer_t op_steer(renamed_op_t op);
    steer_t steer;
    steer.no_uop = op.m.f.zero_idiom || op.m.fault.valid || op.m.f.fu == FU_NONE ||
        (op.m.f.fu == FU_SYSTEM && op.m.f.op != 6'(SYS_SFENCE_VMA));
    steer.load = !steer.no_uop &&
        (op.m.f.fu == FU_LOAD || (op.m.f.fu == FU_AMO && op.m.f.op == 6'(AMO_LR)));
    steer.store = !steer.no_uop && !steer.load && (op.m.f.fu == FU_STORE || op.m.f.fu == FU_AMO);
    steer.alu = !steer.no_uop && op.m.f.fu == FU_ALU;
    case (op.m.f.fu)
      FU_BRANCH, FU_CSR, FU_SYSTEM: steer.pipe = PIPE_ALUBR;
      FU_MUL, FU_DIV, FU_I2F: steer.pipe = PIPE_MULDIV;
      FU_LOAD, FU_STORE, FU_AMO: steer.pipe = steer.load ? PIPE_LD : PIPE_ST;
      FU_FMA: steer.pipe = PIPE_FP0;
      FU_FADD: steer.pipe = PIPE_FP1;
      default: steer.pipe = PIPE_ALU0;
    endcase
    return steer;
  endfunction

  // reference steering and fit, written from the dispatch rules
  task automatic check();
    int count;
    int take;
    int uops;
    int loads;
    int stores_seen;
    int alus;
    int queue_count[NUM_PIPES];
    int queue_op[NUM_PIPES][2];
    int low;
    int high;
    bit brfirst;
    bit kill;
    slot_class_e stop;
    slot_class_e classes[RENAME_WIDTH];
    stop = SLOT_ST;
    count = 0;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) if (renamed.valid[slot]) count++;
    kill = flush.valid || (branch.valid && branch.mispredict);
    low = (dispatch.used[PIPE_ALU1] < dispatch.used[PIPE_ALU0]) ? PIPE_ALU1 : PIPE_ALU0;
    high = (low == PIPE_ALU0) ? PIPE_ALU1 : PIPE_ALU0;
    brfirst = dispatch.used[PIPE_ALUBR] < dispatch.used[PIPE_ALU0] &&
        dispatch.used[PIPE_ALUBR] < dispatch.used[PIPE_ALU1];
    foreach (queue_count[pipe]) queue_count[pipe] = 0;
    take = 0;
    uops = 0;
    loads = 0;
    stores_seen = 0;
    alus = 0;
    for (int slot = 0; slot < count && !kill; slot++) begin
      renamed_op_t op;
      int pipe;
      int parts;
      bit none;
      bit load;
      bit store;
      op = renamed.op[slot];
      none = op.m.f.zero_idiom || op.m.fault.valid || op.m.f.fu == FU_NONE ||
          (op.m.f.fu == FU_SYSTEM && op.m.f.op != 6'(SYS_SFENCE_VMA));
      load = !none && (op.m.f.fu == FU_LOAD || (op.m.f.fu == FU_AMO && op.m.f.op == 6'(AMO_LR)));
      store = !none && !load && (op.m.f.fu == FU_STORE || op.m.f.fu == FU_AMO);
      parts = none ? 0 : store ? 2 : 1;
      case (op.m.f.fu)
        FU_ALU: begin
          pipe = brfirst ? ((alus == 0) ? PIPE_ALUBR : (alus == 2) ? high : low) :
              ((alus % 2 == 0) ? low : high);
          if (!none) alus++;
        end
        FU_BRANCH, FU_CSR, FU_SYSTEM: pipe = PIPE_ALUBR;
        FU_MUL, FU_DIV, FU_I2F: pipe = PIPE_MULDIV;
        FU_LOAD, FU_STORE, FU_AMO: pipe = load ? PIPE_LD : PIPE_ST;
        FU_FMA: pipe = PIPE_FP0;
        default: pipe = PIPE_FP1;
      endcase
      if (uops + parts > DISPATCH_UOPS || queue_count[pipe] + parts > 2 ||
          queue_count[pipe] + parts > dispatch.free[pipe] || slot + 1 > rob_alloc.free ||
          loads + load > lsq_alloc.lq_free || stores_seen + store > lsq_alloc.sq_free) begin
        if (queue_count[pipe] + parts > 2) queue_limit++;
        if (slot + 1 > rob_alloc.free) stop = SLOT_ROB;
        else if (loads + load > lsq_alloc.lq_free) stop = SLOT_LQ;
        else if (stores_seen + store > lsq_alloc.sq_free) stop = SLOT_SQ;
        else if (queue_count[pipe] + parts > 2 || queue_count[pipe] + parts > dispatch.free[pipe])
          stop = slot_class_e'(int'(SLOT_ALU0) + pipe);
        break;
      end
      if (pipe == PIPE_ALUBR && op.m.f.fu == FU_ALU) alubr_overflow++;
      for (int part = 0; part < parts; part++) begin
        queue_op[pipe][queue_count[pipe]] = slot;
        queue_count[pipe]++;
      end
      uops += parts;
      loads += load;
      stores_seen += store;
      stores += store;
      take++;

      // allocation
      if (!rob_alloc.valid[slot] || rob_alloc.complete[slot] !== none ||
          lsq_alloc.ld_valid[slot] !== load || lsq_alloc.st_valid[slot] !== store) begin
        fail($sformatf("slot %0d allocation flags", slot));
      end
      if (rob_alloc.lq[slot] !== lsq_alloc.next_lq[loads - load] ||
          rob_alloc.sq[slot] !== lsq_alloc.next_sq[stores_seen - store]) begin
        fail($sformatf("slot %0d lq/sq ids", slot));
      end
    end
    if (int'(renamed.taken) != take)
      fail($sformatf("taken %0d, expected %0d", renamed.taken, take));
    if (take < count) partial++;
    taken_total += take;
    for (int slot = take; slot < RENAME_WIDTH; slot++) begin
      if (rob_alloc.valid[slot] || lsq_alloc.ld_valid[slot] || lsq_alloc.st_valid[slot]) begin
        fail($sformatf("slot %0d allocated but not taken", slot));
      end
    end

    // queue writes: the right op, part and ids in each slot, in order
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      for (int write = 0; write < 2; write++) begin
        uop_t uop;
        uop = dispatch.uop[pipe][write];
        if (dispatch.valid[pipe][write] !== (write < queue_count[pipe])) begin
          fail($sformatf(
               "pipe %0d slot %0d valid %0b, expected %0b",
               pipe,
               write,
               dispatch.valid[pipe][write],
               write < queue_count[pipe]
               ));
        end else if (write < queue_count[pipe]) begin
          renamed_op_t op;
          int slot;
          slot = queue_op[pipe][write];
          op   = renamed.op[slot];
          if (uop.rob !== rob_alloc.next_id[slot] || uop.pdst !== op.pdst ||
              int'(uop.pipe) != pipe || uop.f.fu !== op.m.f.fu) begin
            fail($sformatf("pipe %0d slot %0d holds the wrong micro-op", pipe, write));
          end
          if (pipe == PIPE_ST && uop.part !== ((write == 0) ? UOP_STA : UOP_STD)) begin
            fail("store parts out of order");
          end
          if (uop.brmask !== (op.brmask & ~(branch.valid ? brmask_t'(1) << branch.tag : '0))) begin
            fail("branch mask not cleared");
          end
          if (pipe != PIPE_ST && uop.psrc1_ready !== (op.psrc1_ready || (ready.int_wake_valid[0] &&
              ready.int_wake_pdst[0] == op.psrc1 && !op.m.rs1_fp) || (!op.m.rs1_fp && op.psrc1 == 0))) begin
            fail($sformatf("pipe %0d slot %0d ready bit misses a wakeup", pipe, write));
          end
        end
      end
    end
    if (events.dispatch_stall !== (!kill && count > 0 && take == 0)) fail("dispatch_stall");

    // slot classes, counted two cycles later
    if (expected_known == 2) begin
      for (int index = 0; index < SLOT_CLASSES; index++) begin
        if (int'(events.slots[index]) != expected_slots[index]) begin
          fail($sformatf("slot class %0d counts %0d, expected %0d", index,
                         events.slots[index], expected_slots[index]));
        end
      end
    end
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      if (slot < count) classes[slot] = (kill || slot < take) ? SLOT_FILLED : stop;
      else if (model_held) classes[slot] = model_held_class;
      else if (model_refill && renamed.gap == SLOT_EMPTY) classes[slot] = SLOT_EMPTY_REDIRECT;
      else classes[slot] = renamed.gap;
    end
    expected_slots = expected_later;
    foreach (expected_later[index]) expected_later[index] = 0;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      expected_later[classes[slot]]++;
      class_seen[classes[slot]]++;
    end
    if (expected_known < 2) expected_known++;
    if (kill) model_refill = 1;
    else if (count > 0) model_refill = 0;
    model_held = !kill && take < count;
    model_held_class = stop;
  endtask

  initial begin
    rst_n = 1'b0;
    renamed.valid = '0;
    renamed.op = '0;
    renamed.gap = SLOT_EMPTY;
    renamed.steer = '0;
    foreach (class_seen[index]) class_seen[index] = 0;
    dispatch.used = '0;
    dispatch.free = '0;
    rob_alloc.next_id = '0;
    rob_alloc.free = '0;
    lsq_alloc.next_lq = '0;
    lsq_alloc.next_sq = '0;
    lsq_alloc.lq_free = '0;
    lsq_alloc.sq_free = '0;
    branch.valid = 1'b0;
    branch.tag = '0;
    branch.mispredict = 1'b0;
    flush.valid = 1'b0;
    ready.int_wake_valid = '0;
    ready.fp_wake_valid = '0;
    ready.cancel_valid = '0;
    repeat (2) @(posedge clk);
    rst_n = 1'b1;
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      int count;
      // inputs change after the edge, so the slot counters hold the classes of two cycles before
      @(posedge clk);
      #1;
      count = $urandom_range(RENAME_WIDTH);
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        renamed.valid[slot] = slot < count;
        renamed.op[slot] = random_op(cycle * 4 + slot);
        renamed.steer[slot] = op_steer(renamed.op[slot]);
      end
      for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
        dispatch.used[pipe] = 4'($urandom_range(12));
        dispatch.free[pipe] =
            4'($urandom_range(3) == 0 ? $urandom_range(2) : 12 - dispatch.used[pipe]);
      end
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        rob_alloc.next_id[slot] = rob_id_t'($urandom);
        lsq_alloc.next_lq[slot] = lq_id_t'($urandom);
        lsq_alloc.next_sq[slot] = sq_id_t'($urandom);
      end
      rob_alloc.free = ($urandom_range(9) == 0) ? 9'($urandom_range(3)) : 9'd100;
      lsq_alloc.lq_free = ($urandom_range(9) == 0) ? 7'($urandom_range(1)) : 7'd40;
      lsq_alloc.sq_free = ($urandom_range(9) == 0) ? 6'($urandom_range(1)) : 6'd20;
      ready.int_wake_valid = '0;
      ready.int_wake_pdst = '0;
      ready.fp_wake_valid = '0;
      ready.fp_wake_pdst = '0;
      ready.cancel_valid = '0;
      ready.cancel_fp = '0;
      ready.cancel_pdst = '0;
      ready.int_wake_valid[0] = 1'b1;
      ready.int_wake_pdst[0] = renamed.op[$urandom_range(3)].psrc1;
      branch.valid = $urandom_range(9) == 0;
      branch.tag = brtag_t'($urandom_range(11));
      branch.mispredict = branch.valid && $urandom_range(3) == 0;
      flush.valid = $urandom_range(49) == 0;
      renamed.gap = Gaps[$urandom_range(5)];
      #1 check();
    end
    $display(
        "tb_dispatch: %0d taken, %0d partial cycles, %0d stores, %0d alu-br overflows, %0d queue-limit stops",
        taken_total, partial, stores, alubr_overflow, queue_limit);
    if (alubr_overflow < 10 || queue_limit < 10 || partial < 100)
      fail("a scenario was not reached");
    for (int index = 0; index < SLOT_CLASSES; index++) begin
      if (class_seen[index] == 0) fail($sformatf("slot class %0d never seen", index));
    end
    if (errors == 0) $display("PASS tb_dispatch");
    else $fatal(1, "FAIL tb_dispatch: %0d errors", errors);
    $finish;
  end

endmodule
