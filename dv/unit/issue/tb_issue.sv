module tb_issue;
  import dgf_pkg::*;

  logic clk;
  logic rst_n;
  int   errors;
  int   checks;
  int   cycle;

  dgf_dispatch_if dispatch ();
  dgf_ready_if ready ();
  dgf_wakeup_if wakeup ();
  dgf_exec_if exec_alu0 ();
  dgf_exec_if exec_alu1 ();
  dgf_exec_if exec_alubr ();
  dgf_exec_if exec_muldiv ();
  dgf_exec_if exec_i2f ();
  dgf_exec_if exec_ld ();
  dgf_exec_if exec_sta ();
  dgf_exec_if exec_std ();
  dgf_exec_if exec_fp0 ();
  dgf_exec_if exec_fp1 ();
  dgf_wb_if wb_alu0 ();
  dgf_wb_if wb_alu1 ();
  dgf_wb_if wb_alubr ();
  dgf_wb_if wb_ld ();
  dgf_wb_if wb_shared ();
  dgf_wb_if wb_fp0 ();
  dgf_wb_if wb_fp1 ();
  dgf_wb_if wb_ld_fp ();
  dgf_commit_if commit ();
  dgf_branch_if branch ();
  dgf_flush_if flush ();

  dgf_issue dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .dispatch   (dispatch.issue),
      .ready      (ready.source),
      .wakeup     (wakeup.issue),
      .exec_alu0  (exec_alu0.issue),
      .exec_alu1  (exec_alu1.issue),
      .exec_alubr (exec_alubr.issue),
      .exec_muldiv(exec_muldiv.issue),
      .exec_i2f   (exec_i2f.issue),
      .exec_ld    (exec_ld.issue),
      .exec_sta   (exec_sta.issue),
      .exec_std   (exec_std.issue),
      .exec_fp0   (exec_fp0.issue),
      .exec_fp1   (exec_fp1.issue),
      .wb_alu0    (wb_alu0.sink),
      .wb_alu1    (wb_alu1.sink),
      .wb_alubr   (wb_alubr.sink),
      .wb_ld      (wb_ld.sink),
      .wb_shared  (wb_shared.sink),
      .wb_fp0     (wb_fp0.sink),
      .wb_fp1     (wb_fp1.sink),
      .wb_ld_fp   (wb_ld_fp.sink),
      .commit     (commit.sink),
      .branch     (branch.sink),
      .flush      (flush.sink)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // ------------------------------------------------------------------
  // golden dataflow: every result is a fixed function of its operands
  // ------------------------------------------------------------------
  localparam int Horizon = 64;
  localparam int RobSize = 160;

  typedef enum {
    K_ALU,
    K_CSR,
    K_MUL,
    K_DIV,
    K_I2F,
    K_LOAD,
    K_STORE,
    K_FMA,
    K_FADD,
    K_FMISC,
    K_FCVT
  } kind_e;

  typedef struct {
    kind_e kind;
    uop_t  uop;
    uop_t  uop2;
    xlen_t value;
    xlen_t src_value[3];
    preg_t old_pdst;
    logic  old_fp;
    int    rd;
    logic  has_dest;
    int    executed;
    int    executed2;
    logic  complete;
  } entry_t;

  entry_t rob                  [  RobSize];
  int     rob_tail;
  int     rob_head;
  int     rob_count;
  int     rob_wrap_tail;
  int     rob_wrap_head;
  int     dispatched;
  int     committed;

  // branches: one outstanding at a time, resolved one cycle after its EX
  logic   branch_outstanding;
  int     branch_rob;
  brtag_t branch_tag;
  int     resolve_at;
  int     dispatch_block_until;
  int     mispredict_count;
  int     resolve_count;
  logic   kill_int_pdst        [INT_PREGS];
  logic   kill_fp_pdst         [ FP_PREGS];
  logic   rob_killed           [  RobSize];
  int     killed_at            [  RobSize];
  preg_t  saved_int_map        [       32];
  preg_t  saved_fp_map         [       32];

  xlen_t  int_value            [INT_PREGS];
  xlen_t  fp_value             [ FP_PREGS];
  logic   int_ready            [INT_PREGS];
  logic   fp_ready             [ FP_PREGS];
  preg_t  int_map              [       32];
  preg_t  int_committed        [       32];
  preg_t  fp_committed         [       32];
  preg_t  fp_map               [       32];
  preg_t  int_free             [        $];
  preg_t  fp_free              [        $];

  function automatic xlen_t result_of(uop_t u, xlen_t a, xlen_t b, xlen_t c);
    return a * 3 + b * 5 + c * 7 + xlen_t'(u.f.imm) + xlen_t'(u.rob.idx);
  endfunction

  // ------------------------------------------------------------------
  // write ports, scheduled ahead
  // ------------------------------------------------------------------
  typedef struct {
    logic  valid;
    preg_t pdst;
    xlen_t data;
  } write_t;

  write_t int_sched         [   Horizon] [NUM_INT_WB];
  write_t fp_sched          [   Horizon] [ NUM_FP_WB];
  logic   cancel_sched_valid[   Horizon];
  preg_t  cancel_sched_pdst [   Horizon];
  logic   cancel_sched_fp   [   Horizon];
  logic   announce_sched    [   Horizon];
  int     announce_rob      [   Horizon];
  int     complete_sched    [   Horizon] [         $];
  int     div_request_at;
  int     div_rob;
  logic   div_active;
  logic   div_granted;
  int     div_write_at;
  logic   fdiv_dummy;

  xlen_t  int_now           [NUM_INT_WB];
  logic   int_now_valid     [NUM_INT_WB];
  preg_t  int_now_pdst      [NUM_INT_WB];
  xlen_t  fp_now            [ NUM_FP_WB];
  logic   fp_now_valid      [ NUM_FP_WB];
  preg_t  fp_now_pdst       [ NUM_FP_WB];

  function automatic int slot(int ahead);
    return (cycle + ahead) % Horizon;
  endfunction

  task automatic schedule_int(int ahead, int port, preg_t pdst, xlen_t data);
    int s;
    s = slot(ahead);
    if (int_sched[s][port].valid) fail($sformatf("two writes on integer port %0d", port));
    int_sched[s][port] = '{valid: 1'b1, pdst: pdst, data: data};
  endtask

  task automatic schedule_fp(int ahead, int port, preg_t pdst, xlen_t data);
    int s;
    s = slot(ahead);
    if (fp_sched[s][port].valid) fail($sformatf("two writes on fp port %0d", port));
    fp_sched[s][port] = '{valid: 1'b1, pdst: pdst, data: data};
  endtask

  task automatic schedule_complete(int ahead, int index);
    complete_sched[slot(ahead)].push_back(index);
  endtask

  // ------------------------------------------------------------------
  // pipes: resolve operands as the pipes do and check them
  // ------------------------------------------------------------------
  int lane_seen[10];
  int bypass_ex_seen;
  int miss_count;
  int replay_count;
  int denial_count;
  int cancel_squash_count;
  int load_miss_percent;
  logic replay_slot_busy;

  function automatic int find_rob(rob_id_t id);
    return int'(id.idx);
  endfunction

  function automatic xlen_t resolve(logic bypass, logic [2:0] port, xlen_t value, logic is_fp,
                                    preg_t preg, ref int bad);
    if (!bypass) return value;
    bypass_ex_seen++;
    if (is_fp) begin
      if (!fp_now_valid[port] || fp_now_pdst[port] != preg) bad++;
      return fp_now[port];
    end
    if (!int_now_valid[port] || int_now_pdst[port] != preg) bad++;
    return int_now[port];
  endfunction

  task automatic take(virtual dgf_exec_if e, int lane, string name, logic allow_int_bypass,
                      logic allow_fp_bypass);
    int index;
    int bad;
    uop_t u;
    xlen_t v[3];
    logic second;
    if (!e.valid) return;
    u = e.uop;
    index = find_rob(u.rob);
    lane_seen[lane]++;
    bad  = 0;
    v[0] = resolve(e.src1_bypass, e.src1_port, e.src1, u.psrc1_fp, u.psrc1, bad);
    v[1] = resolve(e.src2_bypass, e.src2_port, e.src2, u.psrc2_fp, u.psrc2, bad);
    v[2] = resolve(e.src3_bypass, e.src3_port, e.src3, 1'b1, u.psrc3, bad);
    if (bad != 0)
      fail($sformatf("%s rob %0d bypass from a port without its producer", name, index));
    if ((e.src1_bypass && !(u.psrc1_fp ? allow_fp_bypass : allow_int_bypass)) ||
        (e.src2_bypass && !(u.psrc2_fp ? allow_fp_bypass : allow_int_bypass))) begin
      fail($sformatf("%s rob %0d bypass the pipe cannot take", name, index));
    end
    if (rob[index].uop.rob != u.rob) begin
      fail($sformatf("%s executed unknown rob %0d", name, index));
      return;
    end
    // the fields the pipes read arrive as dispatched
    begin
      uop_t want;
      want = rob[index].uop;
      checks++;
      if (u.f.fu != want.f.fu || u.f.op != want.f.op || u.pdst_valid != want.pdst_valid ||
          (want.pdst_valid && (u.pdst != want.pdst || u.pdst_fp != want.pdst_fp)) ||
          ((lane <= 2 || lane >= 5 && lane <= 7) && u.f.imm != want.f.imm) ||
          ((lane == 3 || lane == 4 || lane >= 8) && u.f.imm[2:0] != want.f.imm[2:0])) begin
        fail($sformatf(
             "%s rob %0d fields changed on the way: fu %0d/%0d op %0d/%0d pdst %0d/%0d imm %h/%h",
             name,
             index,
             u.f.fu,
             want.f.fu,
             u.f.op,
             want.f.op,
             u.pdst,
             want.pdst,
             u.f.imm,
             want.f.imm
             ));
      end
    end
    second = u.part == UOP_STD;
    if (second) begin
      rob[index].executed2++;
      if (rob[index].executed2 > 1) fail($sformatf("%s rob %0d executed twice", name, index));
    end else begin
      rob[index].executed++;
      if (rob[index].executed > 1) fail($sformatf("%s rob %0d executed twice", name, index));
    end
    for (int s = 0; s < 3; s++) begin
      logic used;
      case (s)
        0: used = u.psrc1_valid && !(lane == 7);
        1: used = u.psrc2_valid && !(lane == 5 || lane == 6);
        default: used = u.psrc3_valid;
      endcase
      if (used) begin
        checks++;
        if (v[s] !== rob[index].src_value[s]) begin
          fail($sformatf(
               "%s rob %0d operand %0d: got %h want %h (bypass %b)",
               name,
               index,
               s,
               v[s],
               rob[index].src_value[s],
               s == 0 ? e.src1_bypass : s == 1 ? e.src2_bypass : e.src3_bypass
               ));
        end
      end
    end
  endtask

  function automatic xlen_t value_from(int index);
    return rob[index].value;
  endfunction

  // a micro-op killed this cycle is dropped by its pipe; one killed earlier
  // must never reach EX
  function automatic logic dropped(uop_t u);
    int index;
    index = int'(u.rob.idx);
    if (!rob_killed[index]) return 1'b0;
    if (killed_at[index] < cycle) begin
      errors++;
      $error("cycle %0d: killed rob %0d reached EX", cycle, index);
    end
    return 1'b1;
  endfunction

  task automatic run_pipes();
    virtual dgf_exec_if lanes[10];
    lanes = '{
        exec_alu0,
        exec_alu1,
        exec_alubr,
        exec_muldiv,
        exec_i2f,
        exec_ld,
        exec_sta,
        exec_std,
        exec_fp0,
        exec_fp1
    };
    // alu pipes: write one cycle after EX, a csr two
    for (int p = 0; p < 3; p++) begin
      if (lanes[p].valid && !dropped(lanes[p].uop)) begin
        int index;
        take(lanes[p], p, $sformatf("alu%0d", p), 1'b1, 1'b0);
        index = find_rob(lanes[p].uop.rob);
        if (branch_outstanding && index == branch_rob && p == 2) resolve_at = cycle + 1;
        if (rob[index].kind == K_CSR) begin
          if (lanes[p].uop.rob != commit.head || !commit.head_valid) begin
            fail($sformatf("csr rob %0d issued before reaching the head", index));
          end
          schedule_int(2, p, lanes[p].uop.pdst, value_from(index));
          schedule_complete(2, index);
        end else begin
          if (lanes[p].uop.pdst_valid) schedule_int(1, p, lanes[p].uop.pdst, value_from(index));
          // a branch completes once it has resolved, so nothing younger commits first
          schedule_complete((branch_outstanding && index == branch_rob) ? 2 : 1, index);
        end
      end
    end
    // multiply and divide
    if (exec_muldiv.valid && !dropped(exec_muldiv.uop)) begin
      int index;
      take(exec_muldiv, 3, "muldiv", 1'b1, 1'b0);
      index = find_rob(exec_muldiv.uop.rob);
      if (rob[index].kind == K_MUL) begin
        schedule_int(3, IWB_SHARED, exec_muldiv.uop.pdst, value_from(index));
        schedule_complete(3, index);
      end else begin
        if (div_active) fail("divide issued while the divider is busy");
        div_active = 1'b1;
        div_granted = 1'b0;
        div_rob = index;
        div_request_at = cycle + $urandom_range(3, 12);
      end
    end
    if (exec_i2f.valid && !dropped(exec_i2f.uop)) begin
      int index;
      take(exec_i2f, 4, "i2f", 1'b0, 1'b0);
      index = find_rob(exec_i2f.uop.rob);
      schedule_fp(3, FWB_FP1, exec_i2f.uop.pdst, value_from(index));
      schedule_complete(3, index);
    end
    // loads: AG now, a hit writes four cycles later, a miss is cancelled in
    // DC2 and replayed by the load queue
    if (exec_ld.valid && !dropped(exec_ld.uop)) begin
      int index;
      if (replay_slot_busy) fail("load issued into a replay's slot");
      take(exec_ld, 5, "ld", 1'b1, 1'b0);
      index = find_rob(exec_ld.uop.rob);
      if (exec_ld.uop.pdst_valid && $urandom_range(1, 100) <= load_miss_percent) begin
        int delay;
        miss_count++;
        cancel_sched_valid[slot(2)] = 1'b1;
        cancel_sched_pdst[slot(2)] = exec_ld.uop.pdst;
        cancel_sched_fp[slot(2)] = exec_ld.uop.pdst_fp;
        delay = $urandom_range(3, 20);
        while (announce_sched[slot(delay)] || announce_sched[slot(delay-1)]) delay++;
        announce_sched[slot(delay)] = 1'b1;
        announce_rob[slot(delay)]   = index;
      end else begin
        if (exec_ld.uop.pdst_valid) begin
          if (exec_ld.uop.pdst_fp) schedule_fp(4, FWB_LD, exec_ld.uop.pdst, value_from(index));
          else schedule_int(4, IWB_LD, exec_ld.uop.pdst, value_from(index));
        end
        schedule_complete(4, index);
      end
    end
    if (exec_sta.valid && !dropped(exec_sta.uop)) begin
      take(exec_sta, 6, "sta", 1'b1, 1'b0);
      schedule_complete(1, find_rob(exec_sta.uop.rob));
    end
    if (exec_std.valid && !dropped(exec_std.uop)) begin
      take(exec_std, 7, "std", 1'b1, 1'b1);
      schedule_complete(1, find_rob(exec_std.uop.rob));
    end
    if (exec_fp0.valid && !dropped(exec_fp0.uop)) begin
      int index;
      take(exec_fp0, 8, "fp0", 1'b0, 1'b1);
      index = find_rob(exec_fp0.uop.rob);
      schedule_fp(5, FWB_FP0, exec_fp0.uop.pdst, value_from(index));
      schedule_complete(5, index);
    end
    if (exec_fp1.valid && !dropped(exec_fp1.uop)) begin
      int index;
      int latency;
      take(exec_fp1, 9, "fp1", 1'b0, 1'b1);
      index   = find_rob(exec_fp1.uop.rob);
      latency = (rob[index].kind == K_FMISC) ? 2 : 3;
      if (exec_fp1.uop.pdst_fp) schedule_fp(latency, FWB_FP1, exec_fp1.uop.pdst, value_from(index));
      else schedule_int(latency, IWB_SHARED, exec_fp1.uop.pdst, value_from(index));
      schedule_complete(latency, index);
    end
  endtask



  // ------------------------------------------------------------------
  // dispatch: a random program in order, renamed here
  // ------------------------------------------------------------------
  int mode;
  int weights[11];
  int alu_sources;
  logic order_check;
  int order_last;
  int order_count;
  logic int_wake_now[INT_PREGS];
  logic fp_wake_now[FP_PREGS];
  logic int_cancel_now[INT_PREGS];
  logic fp_cancel_now[FP_PREGS];
  int pending_load;

  preg_t chain_last;
  logic chain_check;
  int chain_cycles[$];

  function automatic logic int_src_ready(preg_t p);
    if (p == 0) return 1'b1;
    return (int_ready[p] || int_wake_now[p]) && !int_cancel_now[p];
  endfunction

  function automatic logic fp_src_ready(preg_t p);
    return (fp_ready[p] || fp_wake_now[p]) && !fp_cancel_now[p];
  endfunction

  function automatic kind_e pick_kind();
    int total;
    int r;
    total = 0;
    foreach (weights[k]) total += weights[k];
    r = $urandom_range(0, total - 1);
    foreach (weights[k]) begin
      if (r < weights[k]) return kind_e'(k);
      r -= weights[k];
    end
    return K_ALU;
  endfunction

  // build one macro-op; returns 0 if it cannot be dispatched this cycle
  function automatic logic build(kind_e kind, ref logic [NUM_PIPES-1:0][1:0] writes,
                                 input logic [NUM_PIPES-1:0][3:0] free);
    entry_t e;
    uop_t u;
    pipe_e pipe;
    int index;
    int need;
    logic dest_fp;
    logic src_fp[3];
    logic src_on[3];
    int rd;
    if (rob_count >= RobSize - 8) return 1'b0;
    case (kind)
      K_ALU: pipe = pipe_e'($urandom_range(0, 2));
      K_CSR: pipe = PIPE_ALUBR;
      K_MUL, K_DIV, K_I2F: pipe = PIPE_MULDIV;
      K_LOAD: pipe = PIPE_LD;
      K_STORE: pipe = PIPE_ST;
      K_FMA: pipe = PIPE_FP0;
      default: pipe = PIPE_FP1;
    endcase
    if ((mode == 1 || mode == 3) && kind == K_ALU) pipe = PIPE_ALU0;
    if (mode == 4 && !branch_outstanding && kind == K_ALU) pipe = PIPE_ALUBR;
    need = (kind == K_STORE) ? 2 : 1;
    if (int'(writes[pipe][0]) + int'(writes[pipe][1]) + need > 2) return 1'b0;
    if (int'(writes[pipe][0]) + int'(writes[pipe][1]) + need > int'(free[pipe])) return 1'b0;
    if (int_free.size() < 2 || fp_free.size() < 2) return 1'b0;
    if (kind == K_DIV && div_active) return 1'b0;

    src_on  = '{1'b0, 1'b0, 1'b0};
    src_fp  = '{1'b0, 1'b0, 1'b0};
    dest_fp = 1'b0;
    case (kind)
      K_ALU: begin
        src_on[0] = 1'b1;
        src_on[1] = mode != 3 && $urandom_range(0, 3) < alu_sources;
      end
      K_CSR, K_I2F, K_LOAD: src_on[0] = 1'b1;
      K_MUL, K_DIV: src_on = '{1'b1, 1'b1, 1'b0};
      K_STORE: begin
        src_on = '{1'b1, 1'b1, 1'b0};
        src_fp[1] = $urandom_range(0, 3) == 0;
      end
      K_FMA: begin
        src_on = '{1'b1, 1'b1, 1'b1};
        src_fp = '{1'b1, 1'b1, 1'b1};
      end
      default: begin
        src_on = '{1'b1, 1'b1, 1'b0};
        src_fp = '{1'b1, 1'b1, 1'b0};
      end
    endcase
    case (kind)
      K_I2F, K_FMA, K_FADD: dest_fp = 1'b1;
      K_LOAD, K_FMISC: dest_fp = $urandom_range(0, 2) == 0;
      default: dest_fp = 1'b0;
    endcase

    index = rob_tail;
    u = '0;
    u.pipe = pipe;
    if (branch_outstanding) u.brmask[branch_tag] = 1'b1;
    u.rob   = '{wrap: rob_wrap_tail[0], idx: ROB_IDX_W'(index)};
    u.f.imm = $urandom;
    // loads and stores carry a sign-extended 12-bit offset
    if (kind == K_LOAD || kind == K_STORE) u.f.imm = {{20{u.f.imm[11]}}, u.f.imm[11:0]};
    case (kind)
      K_ALU: begin
        u.f.fu = FU_ALU;
        u.f.op = op_t'(ALU_ADD);
      end
      K_CSR:   u.f.fu = FU_CSR;
      K_MUL:   u.f.fu = FU_MUL;
      K_DIV:   u.f.fu = FU_DIV;
      K_I2F:   u.f.fu = FU_I2F;
      K_LOAD:  u.f.fu = FU_LOAD;
      K_STORE: u.f.fu = FU_STORE;
      K_FMA:   u.f.fu = FU_FMA;
      K_FADD:  u.f.fu = FU_FADD;
      K_FMISC: u.f.fu = FU_FMISC;
      default: u.f.fu = FU_FCVT;
    endcase

    e.src_value = '{0, 0, 0};
    for (int s = 0; s < 3; s++) begin
      preg_t p;
      logic  r;
      if (!src_on[s]) continue;
      if (src_fp[s]) begin
        p = fp_map[$urandom_range(0, 31)];
        if (mode == 1 && s == 0) p = preg_t'(pending_load);
        r = fp_src_ready(p);
        e.src_value[s] = fp_value[p];
      end else begin
        // recent results are favoured so chains form
        p = int_map[(mode==2)?$urandom_range(0, 5) : $urandom_range(0, 31)];
        if (mode == 1 && s == 0) p = preg_t'(pending_load);
        if (mode == 3 && s == 0) p = chain_last;
        r = int_src_ready(p);
        e.src_value[s] = int_value[p];
      end
      case (s)
        0: begin
          u.psrc1 = p;
          u.psrc1_valid = 1'b1;
          u.psrc1_fp = src_fp[s];
          u.psrc1_ready = r;
        end
        1: begin
          u.psrc2 = p;
          u.psrc2_valid = 1'b1;
          u.psrc2_fp = src_fp[s];
          u.psrc2_ready = r;
        end
        default: begin
          u.psrc3 = p;
          u.psrc3_valid = 1'b1;
          u.psrc3_ready = r;
        end
      endcase
    end

    e.kind = kind;
    e.has_dest = kind != K_STORE;
    e.executed = 0;
    e.executed2 = (kind == K_STORE) ? 0 : 1;
    e.complete = 1'b0;
    e.value = result_of(u, e.src_value[0], e.src_value[1], e.src_value[2]);
    e.rd = 0;
    if (e.has_dest) begin
      preg_t p;
      rd = (mode == 2) ? $urandom_range(0, 5) : $urandom_range(0, 31);
      if (dest_fp) begin
        p = fp_free.pop_front();
        e.old_pdst = fp_map[rd];
        fp_map[rd] = p;
        fp_value[p] = e.value;
        fp_ready[p] = 1'b0;
      end else begin
        if (rd == 0) rd = 1;
        p = int_free.pop_front();
        e.old_pdst = int_map[rd];
        int_map[rd] = p;
        int_value[p] = e.value;
        int_ready[p] = 1'b0;
      end
      e.old_fp = dest_fp;
      e.rd = rd;
      u.pdst = p;
      u.pdst_valid = 1'b1;
      u.pdst_fp = dest_fp;
      if (mode == 1 && kind == K_LOAD) pending_load = p;
      if (mode == 3) chain_last = p;
    end
    if (mode == 4 && !branch_outstanding && kind == K_ALU) begin
      u.brtag_valid = 1'b1;
      u.brtag = branch_tag;
      branch_outstanding = 1'b1;
      branch_rob = index;
      resolve_at = -1;
      saved_int_map = int_map;
      saved_fp_map = fp_map;
    end
    rob_killed[index] = 1'b0;
    e.uop = u;
    if (kind == K_STORE) begin
      uop_t sta;
      uop_t std;
      sta = u;
      sta.part = UOP_STA;
      sta.psrc2_valid = 1'b0;
      std = u;
      std.part = UOP_STD;
      std.psrc1_valid = 1'b0;
      dispatch.valid[pipe][writes[pipe][0]] = 1'b1;
      dispatch.uop[pipe][writes[pipe][0]] = sta;
      writes[pipe][0] = 1'b1;
      dispatch.valid[pipe][1] = 1'b1;
      dispatch.uop[pipe][1] = std;
      writes[pipe][1] = 1'b1;
      e.uop2 = std;
    end else begin
      int w;
      w = writes[pipe][0] ? 1 : 0;
      dispatch.valid[pipe][w] = 1'b1;
      dispatch.uop[pipe][w] = u;
      writes[pipe][w] = 1'b1;
    end
    rob[index] = e;
    rob_tail   = (rob_tail + 1) % RobSize;
    if (rob_tail == 0) rob_wrap_tail = 1 - rob_wrap_tail;
    rob_count++;
    dispatched++;
    return 1'b1;
  endfunction

  task automatic dispatch_cycle(int budget);
    logic [NUM_PIPES-1:0][1:0] writes;
    logic [NUM_PIPES-1:0][3:0] free;
    writes = '0;
    free = dispatch.free;
    dispatch.valid = '0;
    // the front end needs several cycles to refill after a mispredict
    if (cycle < dispatch_block_until) return;
    for (int n = 0; n < 4 && budget > 0; n++) begin
      kind_e kind;
      kind = pick_kind();
      if (!build(kind, writes, free)) break;
      budget--;
    end
  endtask

  // ------------------------------------------------------------------
  // commit in order, four a cycle
  // ------------------------------------------------------------------
  task automatic commit_cycle();
    for (int k = 0; k < complete_sched[slot(0)].size(); k++) begin
      int index;
      index = complete_sched[slot(0)][k];
      if (rob_killed[index]) continue;
      if (rob[index].kind == K_STORE) begin
        if (rob[index].executed >= 1 && rob[index].executed2 >= 1) rob[index].complete = 1'b1;
      end else begin
        rob[index].complete = 1'b1;
      end
    end
    complete_sched[slot(0)].delete();
    for (int n = 0; n < 4 && rob_count > 0; n++) begin
      if (!rob[rob_head].complete) break;
      if (rob[rob_head].has_dest) begin
        if (rob[rob_head].old_fp) fp_free.push_back(rob[rob_head].old_pdst);
        else if (rob[rob_head].old_pdst != 0) int_free.push_back(rob[rob_head].old_pdst);
        if (rob[rob_head].old_fp) fp_committed[rob[rob_head].rd] = rob[rob_head].uop.pdst;
        else int_committed[rob[rob_head].rd] = rob[rob_head].uop.pdst;
      end
      rob_head = (rob_head + 1) % RobSize;
      if (rob_head == 0) rob_wrap_head = 1 - rob_wrap_head;
      rob_count--;
      committed++;
    end
    commit.head_valid = rob_count > 0;
    commit.head = '{wrap: rob_wrap_head[0], idx: ROB_IDX_W'(rob_head)};
  endtask

  // ------------------------------------------------------------------
  // one cycle of the environment
  // ------------------------------------------------------------------
  logic announce_last;

  task automatic drive_ports();
    int s;
    s = slot(0);
    for (int p = 0; p < NUM_INT_WB; p++) begin
      if (int_sched[s][p].valid && kill_int_pdst[int_sched[s][p].pdst]) begin
        int_sched[s][p].valid = 1'b0;
      end
      int_now_valid[p] = int_sched[s][p].valid;
      int_now_pdst[p] = int_sched[s][p].pdst;
      int_now[p] = int_sched[s][p].valid ? int_sched[s][p].data : xlen_t'({$urandom, $urandom});
      int_sched[s][p].valid = 1'b0;
    end
    for (int p = 0; p < NUM_FP_WB; p++) begin
      if (fp_sched[s][p].valid && kill_fp_pdst[fp_sched[s][p].pdst]) fp_sched[s][p].valid = 1'b0;
      fp_now_valid[p] = fp_sched[s][p].valid;
      fp_now_pdst[p] = fp_sched[s][p].pdst;
      fp_now[p] = fp_sched[s][p].valid ? fp_sched[s][p].data : xlen_t'({$urandom, $urandom});
      fp_sched[s][p].valid = 1'b0;
    end
    wb_alu0.valid = int_now_valid[IWB_ALU0];
    wb_alu0.pdst = int_now_pdst[IWB_ALU0];
    wb_alu0.data = int_now[IWB_ALU0];
    wb_alu1.valid = int_now_valid[IWB_ALU1];
    wb_alu1.pdst = int_now_pdst[IWB_ALU1];
    wb_alu1.data = int_now[IWB_ALU1];
    wb_alubr.valid = int_now_valid[IWB_ALUBR];
    wb_alubr.pdst = int_now_pdst[IWB_ALUBR];
    wb_alubr.data = int_now[IWB_ALUBR];
    wb_ld.valid = int_now_valid[IWB_LD];
    wb_ld.pdst = int_now_pdst[IWB_LD];
    wb_ld.data = int_now[IWB_LD];
    wb_shared.valid = int_now_valid[IWB_SHARED];
    wb_shared.pdst = int_now_pdst[IWB_SHARED];
    wb_shared.data = int_now[IWB_SHARED];
    wb_fp0.valid = fp_now_valid[FWB_FP0];
    wb_fp0.pdst = fp_now_pdst[FWB_FP0];
    wb_fp0.data = fp_now[FWB_FP0];
    wb_fp1.valid = fp_now_valid[FWB_FP1];
    wb_fp1.pdst = fp_now_pdst[FWB_FP1];
    wb_fp1.data = fp_now[FWB_FP1];
    wb_ld_fp.valid = fp_now_valid[FWB_LD];
    wb_ld_fp.pdst = fp_now_pdst[FWB_LD];
    wb_ld_fp.data = fp_now[FWB_LD];

    // load queue: cancels and replays
    if (cancel_sched_valid[s] && (cancel_sched_fp[s] ? kill_fp_pdst[cancel_sched_pdst[s]] :
                                  kill_int_pdst[cancel_sched_pdst[s]])) begin
      cancel_sched_valid[s] = 1'b0;
    end
    if (announce_sched[s] && rob_killed[announce_rob[s]]) announce_sched[s] = 1'b0;
    wakeup.load_cancel = cancel_sched_valid[s];
    wakeup.load_cancel_pdst = cancel_sched_pdst[s];
    wakeup.load_cancel_fp = cancel_sched_fp[s];
    cancel_sched_valid[s] = 1'b0;
    replay_slot_busy = announce_last;
    wakeup.replay_announce = announce_sched[s];
    wakeup.replay_pdst_valid = 1'b0;
    if (announce_sched[s]) begin
      int index;
      index = announce_rob[s];
      replay_count++;
      wakeup.replay_pdst_valid = 1'b1;
      wakeup.replay_pdst = rob[index].uop.pdst;
      wakeup.replay_fp = rob[index].uop.pdst_fp;
      if (rob[index].uop.pdst_fp) schedule_fp(5, FWB_LD, rob[index].uop.pdst, rob[index].value);
      else schedule_int(5, IWB_LD, rob[index].uop.pdst, rob[index].value);
      schedule_complete(5, index);
    end
    announce_last = announce_sched[s];
    announce_sched[s] = 1'b0;

    resolve_branch();

    // divider
    if (div_active && rob_killed[div_rob]) div_active = 1'b0;
    exec_muldiv.busy = div_active;
    wakeup.int_div_request = div_active && !div_granted && cycle >= div_request_at;
    wakeup.int_div_pdst = rob[div_rob].uop.pdst;
    if (div_granted && cycle == div_write_at) div_active = 1'b0;
  endtask

  task automatic resolve_branch();
    branch.valid = 1'b0;
    branch.mispredict = 1'b0;
    if (cycle >= dispatch_block_until) begin
      for (int p = 0; p < INT_PREGS; p++) kill_int_pdst[p] = 1'b0;
      for (int p = 0; p < FP_PREGS; p++) kill_fp_pdst[p] = 1'b0;
    end
    if (!branch_outstanding || resolve_at != cycle) return;
    resolve_count++;
    branch.valid = 1'b1;
    branch.tag = branch_tag;
    branch.mispredict = $urandom_range(0, 1);
    branch_outstanding = 1'b0;
    // two tags in turn, so a tag comes back while entries of its last use wait
    branch_tag = brtag_t'(branch_tag == 0 ? 1 : 0);
    if (!branch.mispredict) return;
    mispredict_count++;
    while (rob_count > 0 && rob_tail != (branch_rob + 1) % RobSize) begin
      rob_tail = (rob_tail + RobSize - 1) % RobSize;
      if (rob_tail == RobSize - 1) rob_wrap_tail = 1 - rob_wrap_tail;
      rob_killed[rob_tail] = 1'b1;
      killed_at[rob_tail]  = cycle;
      if (rob[rob_tail].has_dest) begin
        if (rob[rob_tail].old_fp) begin
          fp_free.push_front(rob[rob_tail].uop.pdst);
          fp_ready[rob[rob_tail].uop.pdst] = 1'b0;
          kill_fp_pdst[rob[rob_tail].uop.pdst] = 1'b1;
        end else begin
          int_free.push_front(rob[rob_tail].uop.pdst);
          int_ready[rob[rob_tail].uop.pdst] = 1'b0;
          kill_int_pdst[rob[rob_tail].uop.pdst] = 1'b1;
        end
      end
      rob_count--;
      dispatched--;
    end
    int_map = saved_int_map;
    fp_map = saved_fp_map;
    dispatch_block_until = cycle + 7;
  endtask

  task automatic sample_ready();
    for (int p = 0; p < INT_PREGS; p++) begin
      int_wake_now[p]   = 1'b0;
      int_cancel_now[p] = 1'b0;
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      fp_wake_now[p]   = 1'b0;
      fp_cancel_now[p] = 1'b0;
    end
    for (int w = 0; w < 6; w++)
      if (ready.int_wake_valid[w]) int_wake_now[ready.int_wake_pdst[w]] = 1'b1;
    for (int w = 0; w < 3; w++)
      if (ready.fp_wake_valid[w]) fp_wake_now[ready.fp_wake_pdst[w]] = 1'b1;
    for (int c = 0; c < 5; c++) begin
      if (ready.cancel_valid[c]) begin
        if (ready.cancel_fp[c]) fp_cancel_now[ready.cancel_pdst[c]] = 1'b1;
        else int_cancel_now[ready.cancel_pdst[c]] = 1'b1;
      end
    end
    if (wakeup.int_div_request && wakeup.int_div_grant) begin
      div_granted  = 1'b1;
      div_write_at = cycle + 6;
      schedule_int(6, IWB_SHARED, rob[div_rob].uop.pdst, rob[div_rob].value);
      schedule_complete(6, div_rob);
    end
    // coverage of the hard cases
    for (int l = 0; l < 5; l++) begin
      if (dut.rf1_q[l].valid && !dut.rf1_q[l].dead && !dut.granted[l]) denial_count++;
    end
    for (int l = 0; l < 9; l++) if (dut.rf1_q[l].valid && dut.rf1_q[l].dead) cancel_squash_count++;
  endtask

  task automatic update_scoreboard();
    for (int p = 0; p < INT_PREGS; p++) begin
      if (int_wake_now[p]) int_ready[p] = 1'b1;
      if (int_cancel_now[p]) int_ready[p] = 1'b0;
    end
    for (int p = 0; p < FP_PREGS; p++) begin
      if (fp_wake_now[p]) fp_ready[p] = 1'b1;
      if (fp_cancel_now[p]) fp_ready[p] = 1'b0;
    end
  endtask

  // cycle watchdog: a normal run takes about 15,000 cycles
  localparam int WatchdogCycles = 200000;
  always @(posedge clk) begin
    if (cycle > WatchdogCycles) $fatal(1, "FAIL tb_issue: watchdog, %0d cycles", cycle);
  end

  task automatic step(int budget);
    @(negedge clk);
    cycle++;
    commit_cycle();
    drive_ports();
    if (order_check && exec_alu0.valid) begin
      int r;
      r = int'(exec_alu0.uop.rob.idx);
      order_count++;
      if (r <= order_last) fail($sformatf("alu0 issued rob %0d after rob %0d", r, order_last));
      order_last = r;
    end
    if (chain_check && exec_alu0.valid) chain_cycles.push_back(cycle);
    run_pipes();
    #1;
    sample_ready();
    dispatch_cycle(budget);
    update_scoreboard();
  endtask

  // a flush from commit: everything in flight is dropped and the maps
  // return to their committed state
  int   flush_count;
  logic flushed_last;

  task automatic flush_step();
    @(negedge clk);
    cycle++;
    commit_cycle();
    // this cycle's writes belong to micro-ops that complete now
    drive_ports();
    for (int s = 0; s < Horizon; s++) begin
      for (int p = 0; p < NUM_INT_WB; p++) int_sched[s][p].valid = 1'b0;
      for (int p = 0; p < NUM_FP_WB; p++) fp_sched[s][p].valid = 1'b0;
      cancel_sched_valid[s] = 1'b0;
      announce_sched[s] = 1'b0;
      complete_sched[s].delete();
    end
    div_active = 1'b0;
    div_granted = 1'b0;
    announce_last = 1'b0;
    flush.valid = 1'b1;
    dispatch.valid = '0;
    while (rob_count > 0) begin
      rob_tail = (rob_tail + RobSize - 1) % RobSize;
      if (rob_tail == RobSize - 1) rob_wrap_tail = 1 - rob_wrap_tail;
      if (rob[rob_tail].has_dest) begin
        if (rob[rob_tail].old_fp) begin
          fp_free.push_front(rob[rob_tail].uop.pdst);
          fp_ready[rob[rob_tail].uop.pdst] = 1'b0;
        end else begin
          int_free.push_front(rob[rob_tail].uop.pdst);
          int_ready[rob[rob_tail].uop.pdst] = 1'b0;
        end
      end
      rob_count--;
      dispatched--;
    end
    for (int r = 0; r < 32; r++) begin
      int_map[r] = int_committed[r];
      fp_map[r] = fp_committed[r];
      int_ready[int_map[r]] = 1'b1;
      fp_ready[fp_map[r]] = 1'b1;
    end
    commit.head_valid = 1'b0;
    flush_count++;
    if ($test$plusargs("trace_flush")) $display("flush at cycle %0d", cycle);
    flushed_last = 1'b1;
    @(negedge clk);
    cycle++;
    flush.valid = 1'b0;
    checks++;
    if (exec_alu0.valid || exec_alu1.valid || exec_alubr.valid || exec_muldiv.valid ||
        exec_i2f.valid || exec_ld.valid || exec_sta.valid || exec_std.valid || exec_fp0.valid ||
        exec_fp1.valid) begin
      fail("micro-op issued across a flush");
    end
    drive_ports();
    #1;
    sample_ready();
    update_scoreboard();
  endtask

  task automatic drain(int limit);
    int start;
    start = cycle;
    while (rob_count > 0) begin
      step(0);
      if (cycle - start > limit) begin
        fail($sformatf("hang: %0d macro-ops still in flight, head rob %0d", rob_count, rob_head));
        for (int n = 0; n < 3 && n < rob_count; n++) begin
          int i;
          i = (rob_head + n) % RobSize;
          $display("  rob %0d kind %s executed %0d/%0d complete %b", i, rob[i].kind.name(),
                   rob[i].executed, rob[i].executed2, rob[i].complete);
        end
        return;
      end
    end
  endtask

  task automatic run_random(int count, int miss_percent, int flush_every = 0);
    load_miss_percent = miss_percent;
    while (dispatched < count) begin
      if (flush_every > 0 && $urandom_range(1, flush_every) == 1) flush_step();
      else step(4);
    end
    drain(2000);
    for (int n = 0; n < 10; n++) step(0);
  endtask

  // ------------------------------------------------------------------
  // tests
  // ------------------------------------------------------------------
  int burst_start;

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    flush_count = 0;
    flushed_last = 1'b0;
    chain_check = 1'b0;
    branch_outstanding = 1'b0;
    branch_tag = '0;
    resolve_at = -1;
    dispatch_block_until = 0;
    mispredict_count = 0;
    resolve_count = 0;
    for (int n = 0; n < RobSize; n++) rob_killed[n] = 1'b0;
    for (int p = 0; p < INT_PREGS; p++) kill_int_pdst[p] = 1'b0;
    for (int p = 0; p < FP_PREGS; p++) kill_fp_pdst[p] = 1'b0;
    mode = 0;
    order_check = 1'b0;
    order_last = -1;
    alu_sources = 3;
    announce_last = 1'b0;
    div_active = 1'b0;
    div_granted = 1'b0;
    div_rob = 0;
    rob_head = 0;
    rob_tail = 0;
    rob_count = 0;
    rob_wrap_head = 0;
    rob_wrap_tail = 0;
    for (int s = 0; s < Horizon; s++) begin
      for (int p = 0; p < NUM_INT_WB; p++) int_sched[s][p].valid = 1'b0;
      for (int p = 0; p < NUM_FP_WB; p++) fp_sched[s][p].valid = 1'b0;
      cancel_sched_valid[s] = 1'b0;
      announce_sched[s] = 1'b0;
    end
    dispatch.valid = '0;
    dispatch.uop = '0;
    wakeup.load_cancel = 1'b0;
    wakeup.load_cancel_pdst = '0;
    wakeup.load_cancel_fp = 1'b0;
    wakeup.replay_announce = 1'b0;
    wakeup.replay_pdst = '0;
    wakeup.replay_pdst_valid = 1'b0;
    wakeup.replay_fp = 1'b0;
    wakeup.int_div_request = 1'b0;
    wakeup.int_div_pdst = '0;
    wakeup.fp_div_request = 1'b0;
    wakeup.fp_div_pdst = '0;
    wakeup.fp_div_to_int = 1'b0;
    exec_muldiv.busy = 1'b0;
    exec_fp1.busy = 1'b0;
    exec_alu0.busy = 1'b0;
    exec_alu1.busy = 1'b0;
    exec_alubr.busy = 1'b0;
    exec_i2f.busy = 1'b0;
    exec_ld.busy = 1'b0;
    exec_sta.busy = 1'b0;
    exec_std.busy = 1'b0;
    exec_fp0.busy = 1'b0;
    branch.valid = 1'b0;
    branch.mispredict = 1'b0;
    branch.tag = '0;
    flush.valid = 1'b0;
    commit.head_valid = 1'b0;
    commit.head = '0;

    // architectural state in the files through the write ports
    int_value[0] = '0;
    int_ready[0] = 1'b1;
    for (int r = 0; r < 32; r++) begin
      int_map[r] = preg_t'(r);
      fp_map[r] = preg_t'(r);
      int_committed[r] = preg_t'(r);
      fp_committed[r] = preg_t'(r);
      int_value[r] = (r == 0) ? '0 : {$urandom, $urandom};
      fp_value[r] = {$urandom, $urandom};
      int_ready[r] = 1'b1;
      fp_ready[r] = 1'b1;
    end
    for (int p = 32; p < INT_PREGS; p++) begin
      int_free.push_back(preg_t'(p));
      int_ready[p] = 1'b0;
    end
    for (int p = 32; p < FP_PREGS; p++) begin
      fp_free.push_back(preg_t'(p));
      fp_ready[p] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int r = 1; r < 32; r++)
    schedule_int(1 + r / NUM_INT_WB, r % NUM_INT_WB, preg_t'(r), int_value[r]);
    for (int r = 0; r < 32; r++)
    schedule_fp(1 + r / NUM_FP_WB, r % NUM_FP_WB, preg_t'(r), fp_value[r]);
    for (int n = 0; n < 14; n++) step(0);

    // mixed random program with load misses
    weights = '{40, 1, 8, 2, 4, 14, 8, 5, 5, 4, 3};
    run_random(6000, 20);
    // integer-heavy, two file operands each: more than six reads a cycle
    weights = '{60, 0, 15, 0, 0, 10, 0, 0, 0, 0, 0};
    alu_sources = 4;
    run_random(12000, 0);
    // short dependence chains through missing loads
    mode = 2;
    weights = '{50, 0, 5, 0, 0, 25, 5, 0, 0, 0, 0};
    run_random(18000, 40);
    mode = 0;

    // flushes in mid-traffic
    weights = '{40, 1, 8, 2, 4, 14, 8, 5, 5, 4, 3};
    burst_start = dispatched;
    run_random(burst_start + 5000, 20, 150);
    checks++;
    if (flush_count == 0) fail("no flush was exercised");

    // oldest first: a burst of alu0 micro-ops all waiting on one load that
    // misses, released together by its replay
    mode = 1;
    weights = '{0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0};
    load_miss_percent = 100;
    burst_start = dispatched;
    while (dispatched < burst_start + 1) step(1);
    weights = '{1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    order_check = 1'b1;
    order_last = -1;
    while (dispatched < burst_start + 11) step(1);
    drain(500);
    load_miss_percent = 0;
    order_check = 1'b0;
    checks++;
    if (order_count != 10) fail($sformatf("oldest-first burst issued %0d of 10", order_count));
    mode = 0;

    // branches resolved in alu-br, half of them mispredicted
    mode = 4;
    weights = '{40, 0, 8, 2, 4, 14, 8, 5, 5, 4, 3};
    burst_start = dispatched;
    run_random(burst_start + 6000, 20);
    mode = 0;
    checks++;
    if (mispredict_count == 0 || resolve_count == mispredict_count) begin
      fail("branch kills or clears never exercised");
    end

    // back-to-back: a chain of dependent alu operations issues one a cycle
    mode = 3;
    weights = '{1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    chain_last = int_map[1];
    chain_check = 1'b1;
    burst_start = dispatched;
    while (dispatched < burst_start + 12) step(2);
    drain(200);
    chain_check = 1'b0;
    mode = 0;
    checks++;
    if (chain_cycles.size() != 12) fail($sformatf("chain issued %0d of 12", chain_cycles.size()));
    for (int n = 1; n < chain_cycles.size(); n++) begin
      checks++;
      if (chain_cycles[n] != chain_cycles[n-1] + 1) begin
        fail($sformatf(
             "chain link %0d issued %0d cycles after the previous",
             n,
             chain_cycles[n] - chain_cycles[n-1]
             ));
      end
    end

    for (int n = 0; n < RobSize; n++) begin
      if (rob[n].executed > 1 || rob[n].executed2 > 1) fail($sformatf("rob %0d executed twice", n));
    end
    $display("tb_issue: %0d macro-ops, %0d cycles, lanes %p", committed, cycle, lane_seen);
    $display("tb_issue: %0d flushes, %0d branches, %0d mispredicted", flush_count, resolve_count,
             mispredict_count);
    $display(
        "tb_issue: %0d EX bypasses, %0d load misses, %0d replays, %0d port denials, %0d shadow squashes",
        bypass_ex_seen, miss_count, replay_count, denial_count, cancel_squash_count);
    checks++;
    if (denial_count == 0 || miss_count == 0 || cancel_squash_count == 0) begin
      fail("a required case was never exercised");
    end
    $display("tb_issue: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS tb_issue");
    else $fatal(1, "FAIL tb_issue");
    $finish;
  end

endmodule
