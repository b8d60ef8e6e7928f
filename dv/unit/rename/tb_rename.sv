module tb_rename #(
    parameter int unsigned CYCLES = 30000
);
  import dgf_pkg::*;

  localparam int unsigned IntRegs = INT_PREGS;
  localparam int unsigned FpRegs = FP_PREGS;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  dgf_macro_if macro ();
  dgf_renamed_if renamed ();
  dgf_ready_if ready ();
  dgf_commit_if commit ();
  dgf_branch_if branch ();
  dgf_flush_if flush ();

  dgf_rename dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .macro  (macro.sink),
      .renamed(renamed.source),
      .ready  (ready.sink),
      .commit (commit.sink),
      .branch (branch.sink),
      .flush  (flush.sink)
  );

  // in-flight macro-op as the reference model sees it
  typedef struct {
    longint    id;
    macro_op_t m;
    logic      writes;
    logic      fp;
    preg_t     pdst;
    preg_t     old_pdst;
    logic      branch;
    brtag_t    tag;
    brmask_t   brmask;
    logic      resolved;
    int        seen;
  } entry_t;

  // reference state
  preg_t int_map[32];
  preg_t fp_map[32];
  preg_t committed_int_map[32];
  preg_t committed_fp_map[32];
  bit int_free[IntRegs];
  bit fp_free[FpRegs];
  bit int_ready[IntRegs];
  bit fp_ready[FpRegs];
  entry_t rob[$];
  macro_op_t expected[$];
  int seen_cycle[longint];
  int produced_cycle_int[32];
  int produced_cycle_fp[32];
  bit tag_live[NUM_CHECKPOINTS];

  // decode side
  macro_op_t group[DECODE_WIDTH];
  logic [DECODE_WIDTH-1:0] group_valid;
  longint next_id = 1;

  // knobs of the current phase
  int commit_percent;
  int resolve_percent;
  int mispredict_percent;
  int flush_per_mille;
  int take_percent;
  int fault_per_mille;
  int branch_percent;
  int narrow_regs;

  // results
  int errors = 0;
  int cycle = 0;
  int renamed_count = 0;
  int committed_count = 0;
  int mispredicts = 0;
  int flushes = 0;
  int traps = 0;
  int zero_idioms = 0;
  int checkpoint_stalls = 0;
  int free_list_stalls = 0;
  int back_to_back = 0;
  int invariant_checks = 0;
  int last_progress = 0;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // zero idioms as the architecture defines them, written from the ISA
  function automatic bit reference_zero(macro_op_t m);
    bit rs1_x0;
    bit rs2_x0;
    bit same;
    if (!m.rd_valid || m.rd_fp || m.rd == 0 || m.fault.valid) return 0;
    if (m.f.zero_idiom) return 1;
    if (m.f.fu != FU_ALU || m.f.fuse != FUSE_NONE) return 0;
    rs1_x0 = !m.rs1_valid || (!m.rs1_fp && m.rs1 == 0);
    rs2_x0 = m.rs2_valid ? (!m.rs2_fp && m.rs2 == 0) : (m.f.imm == 0);
    same   = m.rs1_valid && m.rs2_valid && !m.rs1_fp && !m.rs2_fp && m.rs1 == m.rs2;
    case (m.f.op)
      6'(ALU_ADD), 6'(ALU_ADDW), 6'(ALU_OR): return rs1_x0 && rs2_x0;
      6'(ALU_XOR), 6'(ALU_SUB), 6'(ALU_SUBW): return (rs1_x0 && rs2_x0) || same;
      6'(ALU_SLL), 6'(ALU_SRL), 6'(ALU_SRA), 6'(ALU_SLLW), 6'(ALU_SRLW), 6'(ALU_SRAW):
      return rs1_x0;
      default: return 0;
    endcase
  endfunction

  function automatic areg_t random_reg();
    return (narrow_regs != 0) ? areg_t'($urandom_range(narrow_regs)) : areg_t'($urandom);
  endfunction

  function automatic macro_op_t random_op();
    macro_op_t m;
    int kind;
    m = '0;
    m.pc.addr = VADDR_W'(next_id);
    next_id++;
    m.insn = $urandom;
    m.f.imm = ($urandom_range(3) == 0) ? 32'd0 : $urandom;
    m.rs1 = random_reg();
    m.rs2 = random_reg();
    m.rs3 = random_reg();
    m.rd = random_reg();
    kind = $urandom_range(99);
    if (kind < branch_percent) begin
      m.f.fu = FU_BRANCH;
      case ($urandom_range(
          3
      ))
        0: m.f.br_cond = BR_JAL;
        1: m.f.br_cond = BR_JALR;
        default: m.f.br_cond = br_cond_e'($urandom_range(5));
      endcase
      m.rs1_valid = m.f.br_cond != BR_JAL;
      m.rs2_valid = m.f.br_cond != BR_JAL && m.f.br_cond != BR_JALR;
      m.rd_valid  = m.f.br_cond == BR_JAL || m.f.br_cond == BR_JALR;
    end else if (kind < branch_percent + 15) begin
      // zero idiom shapes
      m.f.fu = FU_ALU;
      m.rd_valid = 1;
      case ($urandom_range(
          4
      ))
        0: begin
          m.f.op = 6'(ALU_ADD);
          m.rs1 = 0;
          m.rs1_valid = 1;
          m.f.imm = 0;
        end
        1: begin
          m.f.op = ($urandom_range(1) != 0) ? 6'(ALU_XOR) : 6'(ALU_SUB);
          m.rs1_valid = 1;
          m.rs2_valid = 1;
          m.rs2 = m.rs1;
        end
        2: begin
          m.f.op = 6'(ALU_SLL);
          m.rs1 = 0;
          m.rs1_valid = 1;
          m.rs2_valid = 1;
        end
        3: begin
          m.f.op = 6'(ALU_ADD);
          m.rs1_valid = 1;
          m.f.zero_idiom = 1;
        end
        default: begin
          m.f.op = 6'(ALU_OR);
          m.rs1_valid = 1;
          m.rs2_valid = 1;
        end
      endcase
    end else if (kind < branch_percent + 35) begin
      m.f.fu = ($urandom_range(1) != 0) ? FU_FMA : FU_FADD;
      m.rs1_valid = 1;
      m.rs1_fp = 1;
      m.rs2_valid = 1;
      m.rs2_fp = 1;
      m.rs3_valid = m.f.fu == FU_FMA;
      m.rd_valid = 1;
      m.rd_fp = 1;
    end else if (kind < branch_percent + 42) begin
      // fp load, fp store, conversions across the files
      case ($urandom_range(
          2
      ))
        0: begin
          m.f.fu = FU_LOAD;
          m.rs1_valid = 1;
          m.rd_valid = 1;
          m.rd_fp = 1;
        end
        1: begin
          m.f.fu = FU_STORE;
          m.rs1_valid = 1;
          m.rs2_valid = 1;
          m.rs2_fp = 1;
        end
        default: begin
          m.f.fu = FU_FCVT;
          m.rs1_valid = 1;
          m.rs1_fp = 1;
          m.rd_valid = 1;
        end
      endcase
    end else if (kind < branch_percent + 55) begin
      m.f.fu = FU_STORE;
      m.rs1_valid = 1;
      m.rs2_valid = 1;
    end else if ($urandom_range(999) < fault_per_mille) begin
      m.f.fu = FU_LOAD;
      m.rs1_valid = 1;
      m.rd_valid = 1;
      m.fault.valid = 1;
    end else begin
      m.f.fu = ($urandom_range(3) == 0) ? FU_LOAD : FU_ALU;
      m.f.op = 6'(ALU_AND);
      m.rs1_valid = 1;
      m.rs2_valid = m.f.fu == FU_ALU;
      m.rd_valid = 1;
    end
    return m;
  endfunction

  task automatic new_group();
    int count;
    count = $urandom_range(DECODE_WIDTH, 1);
    group_valid = '0;
    for (int slot = 0; slot < DECODE_WIDTH; slot++) begin
      group[slot] = '0;
      if (slot < count) begin
        group[slot] = random_op();
        group_valid[slot] = 1'b1;
        // ops of a group can leave rename before the whole group is taken
        expected.push_back(group[slot]);
      end
    end
  endtask

  function automatic preg_t lookup(areg_t areg, bit fp);
    if (fp) return fp_map[areg];
    return (areg == 0) ? '0 : int_map[areg];
  endfunction

  function automatic bit ready_of(preg_t preg, bit fp);
    return fp ? fp_ready[preg] : int_ready[preg];
  endfunction

  // map state from the committed map and the surviving in-flight ops
  task automatic rebuild_map();
    int_map = committed_int_map;
    fp_map  = committed_fp_map;
    foreach (rob[index]) begin
      if (rob[index].writes) begin
        if (rob[index].fp) fp_map[rob[index].m.rd] = rob[index].pdst;
        else int_map[rob[index].m.rd] = rob[index].pdst;
      end
    end
  endtask

  task automatic free_entry(entry_t entry);
    if (entry.branch) tag_live[entry.tag] = 0;
    if (!entry.writes) return;
    if (entry.fp) fp_free[entry.pdst] = 1;
    else if (entry.pdst != 0) int_free[entry.pdst] = 1;
  endtask

  // dispatch side: check a macro-op leaving rename against the model
  task automatic check_taken(renamed_op_t op);
    macro_op_t want;
    entry_t entry;
    bit zero;
    preg_t [2:0] psrc;
    logic [2:0] ready_bits;
    logic [2:0] valid_bits;
    logic [2:0] fp_bits;
    areg_t [2:0] aregs;
    brmask_t live;

    if (expected.size() == 0) begin
      fail($sformatf("macro-op %0d left rename, none expected", op.m.pc.addr));
      return;
    end
    want = expected.pop_front();
    if (op.m.pc.addr != want.pc.addr) begin
      fail($sformatf("macro-op %0d left rename, expected %0d", op.m.pc.addr, want.pc.addr));
    end

    // sources see the youngest older producer
    psrc = {op.psrc3, op.psrc2, op.psrc1};
    ready_bits = {op.psrc3_ready, op.psrc2_ready, op.psrc1_ready};
    valid_bits = {want.rs3_valid, want.rs2_valid, want.rs1_valid};
    fp_bits = {1'b1, want.rs2_fp, want.rs1_fp};
    aregs = {want.rs3, want.rs2, want.rs1};
    for (int source = 0; source < 3; source++) begin
      preg_t preg;
      preg = valid_bits[source] ? lookup(aregs[source], fp_bits[source]) : '0;
      if (psrc[source] !== preg) begin
        fail($sformatf(
             "op %0d source %0d: p%0d, expected p%0d", want.pc.addr, source + 1, psrc[source], preg
             ));
      end else if (ready_bits[source] !== (valid_bits[source] ? ready_of(
              preg, fp_bits[source]
          ) : 1'b1)) begin
        fail($sformatf(
             "op %0d source %0d p%0d: ready %0b, expected %0b",
             want.pc.addr,
             source + 1,
             preg,
             ready_bits[source],
             !ready_bits[source]
             ));
      end
      if (valid_bits[source] && !(fp_bits[source] == 0 && aregs[source] == 0)) begin
        int produced;
        produced = fp_bits[source] ? produced_cycle_fp[aregs[source]] :
            produced_cycle_int[aregs[source]];
        if (produced == seen_cycle[longint'(want.pc.addr)] - 1) back_to_back++;
      end
    end

    // destination
    entry.id = longint'(want.pc.addr);
    entry.m = op.m;
    entry.writes = want.rd_valid && !want.fault.valid && (want.rd_fp || want.rd != 0);
    entry.fp = want.rd_fp;
    entry.seen = seen_cycle[entry.id];
    zero = reference_zero(want);
    if (zero) zero_idioms++;
    if (op.m.rd_valid !== (want.rd_valid && !want.fault.valid)) begin
      fail($sformatf("op %0d rd_valid %0b", want.pc.addr, op.m.rd_valid));
    end
    if (op.m.f.zero_idiom !== (zero || want.f.zero_idiom)) begin
      fail($sformatf("op %0d zero_idiom %0b, expected %0b", want.pc.addr, op.m.f.zero_idiom, zero));
    end
    if (!entry.writes) begin
      if (op.pdst !== '0)
        fail($sformatf("op %0d writes nothing but has p%0d", want.pc.addr, op.pdst));
    end else begin
      preg_t old;
      old = lookup(want.rd, want.rd_fp);
      if (op.old_pdst !== old) begin
        fail($sformatf("op %0d old mapping p%0d, expected p%0d", want.pc.addr, op.old_pdst, old));
      end
      if (zero) begin
        if (op.pdst !== '0) fail($sformatf("zero idiom %0d got p%0d", want.pc.addr, op.pdst));
      end else if (want.rd_fp) begin
        if (op.pdst >= FpRegs || !fp_free[op.pdst]) begin
          fail($sformatf("op %0d got fp p%0d, which is not free", want.pc.addr, op.pdst));
        end else begin
          fp_free[op.pdst]  = 0;
          fp_ready[op.pdst] = 0;
        end
      end else begin
        if (op.pdst == 0 || op.pdst >= IntRegs || !int_free[op.pdst]) begin
          fail($sformatf("op %0d got p%0d, which is not free", want.pc.addr, op.pdst));
        end else begin
          int_free[op.pdst]  = 0;
          int_ready[op.pdst] = 0;
        end
      end
      if (want.rd_fp) begin
        fp_map[want.rd] = op.pdst;
        produced_cycle_fp[want.rd] = entry.seen;
      end else begin
        int_map[want.rd] = op.pdst;
        produced_cycle_int[want.rd] = entry.seen;
      end
    end
    entry.pdst = op.pdst;
    entry.old_pdst = op.old_pdst;

    // branch masks name exactly the older unresolved branches
    live = '0;
    for (int tag = 0; tag < NUM_CHECKPOINTS; tag++) live[tag] = tag_live[tag];
    if (op.brmask !== live) begin
      fail($sformatf("op %0d brmask %03h, expected %03h", want.pc.addr, op.brmask, live));
    end
    entry.branch   = !want.fault.valid && want.f.fu == FU_BRANCH && want.f.br_cond != BR_JAL;
    entry.brmask   = op.brmask;
    entry.resolved = 0;
    if (op.brtag_valid !== entry.branch) begin
      fail($sformatf("op %0d brtag_valid %0b", want.pc.addr, op.brtag_valid));
    end else if (entry.branch) begin
      if (tag_live[op.brtag]) fail($sformatf("op %0d took live tag %0d", want.pc.addr, op.brtag));
      tag_live[op.brtag] = 1;
      entry.tag = op.brtag;
    end
    rob.push_back(entry);
    renamed_count++;
  endtask

  // every allocatable register is in exactly one of the free list, the map
  // and the old mappings of in-flight macro-ops
  task automatic check_invariant();
    int int_seen[IntRegs];
    int fp_seen [ FpRegs];
    int count;
    int index;
    foreach (int_seen[preg]) int_seen[preg] = 0;
    foreach (fp_seen[preg]) fp_seen[preg] = 0;

    count = dut.int_list.count_q;
    index = dut.int_list.head_q.index;
    for (int item = 0; item < count; item++) begin
      int_seen[dut.int_list.entries[index/4][index%4]]++;
      index = (index + 1) % IntRegs;
    end
    count = dut.fp_list.count_q;
    index = dut.fp_list.head_q.index;
    for (int item = 0; item < count; item++) begin
      fp_seen[dut.fp_list.entries[index/4][index%4]]++;
      index = (index + 1) % (FpRegs - 32);
    end
    for (int areg = 1; areg < 32; areg++) int_seen[dut.maps.int_map[areg]]++;
    for (int areg = 0; areg < 32; areg++) fp_seen[dut.maps.fp_map[areg]]++;
    foreach (rob[item]) begin
      if (rob[item].writes && rob[item].fp) fp_seen[rob[item].old_pdst]++;
      else if (rob[item].writes) int_seen[rob[item].old_pdst]++;
    end
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      if (renamed.valid[slot] && renamed.op[slot].m.rd_valid) begin
        if (renamed.op[slot].m.rd_fp) fp_seen[renamed.op[slot].old_pdst]++;
        else if (renamed.op[slot].m.rd != 0) int_seen[renamed.op[slot].old_pdst]++;
      end
    end
    for (int preg = 1; preg < IntRegs; preg++) begin
      if (int_seen[preg] != 1)
        fail($sformatf("invariant: p%0d held %0d times", preg, int_seen[preg]));
    end
    for (int preg = 0; preg < FpRegs; preg++) begin
      if (fp_seen[preg] != 1) begin
        fail($sformatf("invariant: fp p%0d held %0d times", preg, fp_seen[preg]));
      end
    end
    invariant_checks++;
  endtask

  task automatic model_reset();
    rob.delete();
    expected.delete();
    for (int areg = 0; areg < 32; areg++) begin
      committed_int_map[areg]  = preg_t'(areg);
      committed_fp_map[areg]   = preg_t'(areg);
      produced_cycle_int[areg] = -10;
      produced_cycle_fp[areg]  = -10;
    end
    committed_int_map[0] = 0;
    rebuild_map();
    foreach (int_free[preg]) int_free[preg] = preg >= 32;
    foreach (fp_free[preg]) fp_free[preg] = preg >= 32;
    foreach (int_ready[preg]) int_ready[preg] = 1;
    foreach (fp_ready[preg]) fp_ready[preg] = 1;
    foreach (tag_live[tag]) tag_live[tag] = 0;
  endtask

  task automatic idle_inputs();
    commit.valid = '0;
    commit.rd_valid = '0;
    commit.rd_fp = '0;
    commit.rd = '0;
    commit.pdst = '0;
    commit.old_pdst = '0;
    commit.load = '0;
    commit.store = '0;
    commit.record = '0;
    commit.head_valid = 1'b0;
    commit.head = '0;
    branch.valid = 1'b0;
    branch.tag = '0;
    branch.mispredict = 1'b0;
    branch.redirect_pc = '0;
    branch.rob = '0;
    branch.lq = '0;
    branch.sq = '0;
    branch.record_valid = 1'b0;
    branch.record = '0;
    branch.taken = 1'b0;
    branch.target = '0;
    flush.valid = 1'b0;
    flush.pc = '0;
    ready.int_wake_valid = '0;
    ready.int_wake_pdst = '0;
    ready.fp_wake_valid = '0;
    ready.fp_wake_pdst = '0;
    ready.cancel_valid = '0;
    ready.cancel_fp = '0;
    ready.cancel_pdst = '0;
    renamed.taken = '0;
  endtask

  // phases: mixed traffic, few branch resolutions, slow commit
  task automatic new_phase();
    commit_percent = $urandom_range(100, 5);
    resolve_percent = $urandom_range(60, 2);
    mispredict_percent = $urandom_range(50, 0);
    flush_per_mille = $urandom_range(4, 0);
    fault_per_mille = $urandom_range(5, 0);
    take_percent = $urandom_range(100, 30);
    branch_percent = $urandom_range(40, 5);
    narrow_regs = ($urandom_range(2) == 0) ? 31 : $urandom_range(6, 2);
    case ($urandom_range(
        3
    ))
      0: begin
        resolve_percent = 1;
        mispredict_percent = $urandom_range(10);
        branch_percent = 40;
        flush_per_mille = 0;
        fault_per_mille = 0;
      end
      1: begin
        commit_percent = $urandom_range(3);
        branch_percent = 5;
        flush_per_mille = 0;
        fault_per_mille = 0;
        take_percent = 100;
      end
      default: ;
    endcase
  endtask

  // one clock: sample, choose this cycle's inputs, settle, update the model
  task automatic step();
    int offered;
    int take;
    int kill_kind;
    int victim;
    entry_t resolving;
    bit accepted;

    @(posedge clk);
    #1;
    cycle++;
    idle_inputs();
    if (cycle % 1500 == 0) new_phase();

    // outputs are a prefix of the group in order
    offered = 0;
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      if (renamed.valid[slot]) begin
        if (offered != slot) fail("renamed.valid is not a prefix");
        offered++;
        if (!seen_cycle.exists(longint'(renamed.op[slot].m.pc.addr))) begin
          seen_cycle[longint'(renamed.op[slot].m.pc.addr)] = cycle;
        end
      end
    end
    if (!dut.busy) check_invariant();
    if (dut.r1_valid != '0 && !macro.ready) begin
      if (!dut.tag_free) checkpoint_stalls++;
      if (dut.int_count < 8 || dut.fp_count < 8) free_list_stalls++;
    end

    // branch resolution, traps and flushes
    kill_kind = 0;
    victim = -1;
    foreach (rob[index]) begin
      if (victim < 0 && rob[index].branch && !rob[index].resolved && $urandom_range(
              99
          ) < resolve_percent) begin
        victim = index;
      end
    end
    if (rob.size() != 0 && rob[0].m.fault.valid) begin
      kill_kind = 2;
      traps++;
    end else if ($urandom_range(999) < flush_per_mille) begin
      kill_kind = 2;
    end else if (victim >= 0) begin
      resolving = rob[victim];
      branch.valid = 1'b1;
      branch.tag = resolving.tag;
      branch.mispredict = $urandom_range(99) < mispredict_percent;
      kill_kind = branch.mispredict ? 1 : 0;
    end

    // commit from the head, stopping at an unresolved branch or a fault
    if (kill_kind != 2) begin
      for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
        if (rob.size() == 0 || (rob[0].branch && !rob[0].resolved) || rob[0].m.fault.valid ||
            $urandom_range(
                99
            ) >= commit_percent || (victim == 0)) begin
          break;
        end
        commit.valid[slot] = 1'b1;
        commit.rd_valid[slot] = rob[0].m.rd_valid;
        commit.rd_fp[slot] = rob[0].m.rd_fp;
        commit.rd[slot] = rob[0].m.rd;
        commit.pdst[slot] = rob[0].pdst;
        commit.old_pdst[slot] = rob[0].old_pdst;
        if (rob[0].writes) begin
          if (rob[0].fp) begin
            fp_free[rob[0].old_pdst] = 1;
            committed_fp_map[rob[0].m.rd] = rob[0].pdst;
          end else begin
            if (rob[0].old_pdst != 0) int_free[rob[0].old_pdst] = 1;
            committed_int_map[rob[0].m.rd] = rob[0].pdst;
          end
        end
        void'(rob.pop_front());
        committed_count++;
        last_progress = cycle;
        if (victim >= 0) victim--;
      end
    end

    // wakeups of dispatched destinations, and the odd cancel
    begin
      int wakes;
      int fp_wakes;
      wakes = 0;
      fp_wakes = 0;
      foreach (rob[index]) begin
        if (rob[index].writes && rob[index].pdst != 0 && $urandom_range(9) < 3) begin
          if (rob[index].fp && fp_wakes < 3 && !fp_ready[rob[index].pdst]) begin
            ready.fp_wake_valid[fp_wakes] = 1'b1;
            ready.fp_wake_pdst[fp_wakes]  = rob[index].pdst;
            fp_wakes++;
          end else if (!rob[index].fp && wakes < 6 && !int_ready[rob[index].pdst]) begin
            ready.int_wake_valid[wakes] = 1'b1;
            ready.int_wake_pdst[wakes]  = rob[index].pdst;
            wakes++;
          end
        end
      end
      if (rob.size() > 0 && $urandom_range(9) < 3) begin
        int index;
        index = $urandom_range(rob.size() - 1);
        if (rob[index].writes && rob[index].pdst != 0) begin
          ready.cancel_valid[0] = 1'b1;
          ready.cancel_fp[0] = rob[index].fp;
          ready.cancel_pdst[0] = rob[index].pdst;
        end
      end
    end

    // dispatch takes a prefix, nothing in a cycle that kills
    take = 0;
    if (kill_kind == 0 && offered > 0 && $urandom_range(99) < take_percent) begin
      take = $urandom_range(offered);
    end
    renamed.taken = 3'(take);
    for (int slot = 0; slot < take; slot++) check_taken(renamed.op[slot]);
    if (take > 0) last_progress = cycle;

    // drive the group and see whether rename takes it at this edge
    macro.valid = group_valid;
    for (int slot = 0; slot < DECODE_WIDTH; slot++) macro.op[slot] = group[slot];
    flush.valid = (kill_kind == 2);
    #1;
    accepted = macro.ready && kill_kind == 0;
    if (kill_kind != 0 && macro.ready) fail("macro.ready in a cycle that kills");

    // ready events land at the edge
    for (int wake = 0; wake < 6; wake++) begin
      if (ready.int_wake_valid[wake]) int_ready[ready.int_wake_pdst[wake]] = 1;
    end
    for (int wake = 0; wake < 3; wake++) begin
      if (ready.fp_wake_valid[wake]) fp_ready[ready.fp_wake_pdst[wake]] = 1;
    end
    if (ready.cancel_valid[0]) begin
      if (ready.cancel_fp[0]) fp_ready[ready.cancel_pdst[0]] = 0;
      else int_ready[ready.cancel_pdst[0]] = 0;
    end

    if (kill_kind == 2) begin
      // a flush squashes everything uncommitted
      foreach (rob[index]) free_entry(rob[index]);
      rob.delete();
      expected.delete();
      rebuild_map();
      foreach (tag_live[tag]) tag_live[tag] = 0;
      flushes++;
      new_group();
    end else if (branch.valid) begin
      int position;
      position = -1;
      foreach (rob[index])
      if (rob[index].branch && !rob[index].resolved && rob[index].tag == branch.tag)
        position = index;
      if (position < 0) begin
        fail("resolved branch not found");
      end else begin
        rob[position].resolved = 1;
        tag_live[branch.tag]   = 0;
        for (int index = 0; index < rob.size(); index++) begin
          if (rob[index].brmask[branch.tag] !== (index > position)) begin
            fail($sformatf(
                 "op %0d brmask %03h against tag %0d", rob[index].id, rob[index].brmask, branch.tag
                 ));
          end
          rob[index].brmask[branch.tag] = 1'b0;
        end
        if (branch.mispredict) begin
          if ($test$plusargs("trace")) begin
            $display("c%0d mispredict tag %0d at %0d of %0d", cycle, branch.tag, position,
                     rob.size());
            foreach (rob[index])
            $display(
                "  %0d id %0d br %0b tag %0d res %0b",
                index,
                rob[index].id,
                rob[index].branch,
                rob[index].tag,
                rob[index].resolved
            );
          end
          while (rob.size() > position + 1) begin
            free_entry(rob[rob.size()-1]);
            void'(rob.pop_back());
          end
          expected.delete();
          rebuild_map();
          mispredicts++;
          new_group();
        end
      end
    end
    if (accepted) new_group();

    if (cycle - last_progress > 3000) begin
      fail("no progress for 3000 cycles");
      last_progress = cycle;
    end
  endtask

  initial begin
    rst_n = 1'b0;
    idle_inputs();
    macro.valid = '0;
    macro.op = '0;
    macro.record_wait = 1'b0;
    new_phase();
    commit_percent = 90;
    model_reset();
    new_group();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int count = 0; count < CYCLES; count++) step();

    // a reset in mid-traffic, then a group in the first cycle after it
    @(posedge clk);
    #1 rst_n = 1'b0;
    idle_inputs();
    @(posedge clk);
    #1 rst_n = 1'b1;
    model_reset();
    new_group();
    for (int count = 0; count < 2000; count++) step();

    $display("tb_rename: %0d renamed, %0d committed, %0d mispredicts, %0d flushes (%0d traps)",
             renamed_count, committed_count, mispredicts, flushes, traps);
    $display(
        "tb_rename: %0d zero idioms, %0d back-to-back dependences, %0d checkpoint stalls, %0d free-list stalls, %0d invariant checks",
        zero_idioms, back_to_back, checkpoint_stalls, free_list_stalls, invariant_checks);
    if (renamed_count < CYCLES / 5 || mispredicts < 50 || flushes < 5 || zero_idioms < 100 ||
        back_to_back < 100 || checkpoint_stalls < 10 || free_list_stalls < 10) begin
      fail("a scenario was not reached often enough");
    end
    if (errors == 0) $display("PASS tb_rename");
    else $fatal(1, "FAIL tb_rename: %0d errors", errors);
    $finish;
  end

endmodule
