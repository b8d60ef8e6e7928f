module tb_fpu;
  import dgf_pkg::*;

  localparam int MaxVectors = 200000;
  localparam int Window = 64;

  logic clk;
  logic rst_n;
  int   errors;
  int   checks;
  int   cycle;

  dgf_exec_if exec_fp0 ();
  dgf_exec_if exec_fp1 ();
  dgf_exec_if exec_i2f ();
  dgf_wb_if wb_fp0 ();
  dgf_wb_if wb_fp1 ();
  dgf_wb_if wb_fp1_int ();
  dgf_wb_if wb_ld_fp ();
  dgf_wb_if wb_alu0 ();
  dgf_wb_if wb_alu1 ();
  dgf_wb_if wb_alubr ();
  dgf_wb_if wb_ld ();
  dgf_wb_if wb_shared ();
  dgf_complete_if done_fp0 ();
  dgf_complete_if done_fp1 ();
  dgf_wakeup_if wakeup ();
  dgf_csr_if csr ();
  dgf_branch_if branch ();
  dgf_flush_if flush ();

  dgf_fpu dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .exec_fp0  (exec_fp0.pipe),
      .exec_fp1  (exec_fp1.pipe),
      .exec_i2f  (exec_i2f.pipe),
      .wb_fp0    (wb_fp0.source),
      .wb_fp1    (wb_fp1.source),
      .wb_fp1_int(wb_fp1_int.source),
      .wb_ld_fp  (wb_ld_fp.sink),
      .wb_alu0   (wb_alu0.sink),
      .wb_alu1   (wb_alu1.sink),
      .wb_alubr  (wb_alubr.sink),
      .wb_ld     (wb_ld.sink),
      .wb_shared (wb_shared.sink),
      .done_fp0  (done_fp0.source),
      .done_fp1  (done_fp1.source),
      .wakeup    (wakeup.fpdiv),
      .csr       (csr.sink),
      .branch    (branch.sink),
      .flush     (flush.sink)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // vectors, from the softfloat generator
  typedef struct {
    fu_e        fu;
    fp_op_e     op;
    fp_fmt_e    fmt;
    logic [2:0] imm;
    logic [2:0] rm;
    logic [2:0] frm;
    logic       int_dest;
    xlen_t      a;
    xlen_t      b;
    xlen_t      c;
    xlen_t      expected;
    logic [4:0] flags;
  } vector_t;

  vector_t vectors[$];

  task automatic load_vectors(string path);
    int fd;
    int count;
    int fu;
    int op;
    int fmt;
    int imm;
    int rm;
    int frm;
    int int_dest;
    int flags;
    vector_t v;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "bad vector file header");
    for (int i = 0; i < count && i < MaxVectors; i++) begin
      if ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h %h",
              fu,
              op,
              fmt,
              imm,
              rm,
              frm,
              int_dest,
              v.a,
              v.b,
              v.c,
              v.expected,
              flags
          ) != 12) begin
        $fatal(1, "bad vector line %0d", i + 1);
      end
      v.fu = fu_e'(fu);
      v.op = fp_op_e'(op);
      v.fmt = fp_fmt_e'(fmt);
      v.imm = 3'(imm);
      v.rm = 3'(rm);
      v.frm = 3'(frm);
      v.int_dest = int_dest[0];
      v.flags = 5'(flags);
      vectors.push_back(v);
    end
    $fclose(fd);
    $display("tb_fpu: %0d vectors from %s", vectors.size(), path);
  endtask

  // micro-ops in flight, by rob index
  typedef struct {
    logic    live;
    logic    killed;
    int      index;
    int      due;
    logic    written;
    brmask_t brmask;
  } flight_t;

  flight_t flight[256];
  int next_rob;
  int outstanding;
  int completed;
  int killed_count;
  int sent;

  // write-slot reservations, by cycle
  bit fp1_fp_slot[int];
  bit fp1_int_slot[int];
  bit fp0_slot[int];
  int div_in_flight;

  // divider latency: the first slot request comes six cycles before the earliest write
  int div_issue_cycle;
  int div_issue_index;
  logic div_request_pending;
  int div_latency_checks;

  // divides killed while they iterate, and the issue of the next one
  int div_rob;
  int div_kills;
  int div_kill_cycle;
  logic div_restart_pending;
  int div_restarts;
  int div_restart_first;
  int div_restart_gap_min;
  int div_restart_gap_max;

  function automatic logic special_operand(xlen_t raw, fp_fmt_e fmt);
    if (fmt == FMT_D) return raw[62:52] == '1 || raw[62:0] == '0;
    if (raw[63:32] != '1) return 1'b1;
    return raw[30:23] == '1 || raw[30:0] == '0;
  endfunction

  // the specification's latency from EX to the write with the slot granted at once
  function automatic int expected_div_latency(vector_t v);
    logic special;
    special = special_operand(v.a, v.fmt);
    if (v.op == FP_DIV) special = special || special_operand(v.b, v.fmt);
    else special = special || (v.fmt == FMT_D ? v.a[63] : v.a[31]);
    if (special) return 8;
    return (v.fmt == FMT_D) ? 22 : 15;
  endfunction

  function automatic logic short_op(vector_t v);
    return v.fu == FU_FMISC;
  endfunction

  task automatic clear_inputs();
    exec_fp0.valid = 1'b0;
    exec_fp1.valid = 1'b0;
    exec_i2f.valid = 1'b0;
    exec_fp0.uop = '0;
    exec_fp1.uop = '0;
    exec_i2f.uop = '0;
    exec_fp0.src1_bypass = 1'b0;
    exec_fp0.src2_bypass = 1'b0;
    exec_fp0.src3_bypass = 1'b0;
    exec_fp1.src1_bypass = 1'b0;
    exec_fp1.src2_bypass = 1'b0;
    exec_fp1.src3_bypass = 1'b0;
    exec_i2f.src1_bypass = 1'b0;
    exec_i2f.src2_bypass = 1'b0;
    exec_i2f.src3_bypass = 1'b0;
    wb_ld_fp.valid = 1'b0;
    wb_ld_fp.pdst = '0;
    wb_ld_fp.data = {$urandom(), $urandom()};
    branch.valid = 1'b0;
    branch.mispredict = 1'b0;
    flush.valid = 1'b0;
  endtask

  // one micro-op onto a pipe; the loaded operand of a random source comes
  // over the load write port instead of the file
  task automatic issue(int index, int which);
    vector_t v;
    uop_t u;
    int rob;
    logic [2:0] ld_port;
    v = vectors[index];
    rob = next_rob;
    next_rob = (next_rob + 1) % 256;
    u = '0;
    u.f.fu = v.fu;
    u.f.op = op_t'(v.op);
    u.f.fp_fmt = v.fmt;
    u.f.rm = v.rm;
    u.f.imm = 32'(v.imm);
    u.rob.idx = 8'(rob);
    u.pdst = preg_t'(rob);
    u.pdst_valid = 1'b1;
    u.pdst_fp = !v.int_dest;
    u.brmask = brmask_t'($urandom_range(0, 4095)) & brmask_t'($urandom_range(0, 4095));
    if (v.rm == 3'd7) csr.frm = v.frm;
    ld_port = 3'(FWB_LD);
    if (flight[rob].live && !flight[rob].killed) begin
      $error("rob %0d still in flight, written %0d due %0d now %0d: %s", rob, flight[rob].written,
             flight[rob].due, cycle, describe(flight[rob].index));
      errors++;
    end
    flight[rob] = '{
        live: 1'b1,
        killed: 1'b0,
        index: index,
        due: 0,
        written: 1'b0,
        brmask: u.brmask
    };
    outstanding++;
    sent++;
    case (which)
      0: begin
        exec_fp0.valid = 1'b1;
        exec_fp0.uop = u;
        exec_fp0.src1 = v.a;
        exec_fp0.src2 = v.b;
        exec_fp0.src3 = v.c;
        flight[rob].due = cycle + 5;
        if ($urandom_range(0, 9) == 0 && !wb_ld_fp.valid) begin
          wb_ld_fp.valid = 1'b1;
          exec_fp0.src3_bypass = 1'b1;
          exec_fp0.src3_port = ld_port;
          exec_fp0.src3 = $urandom();
          wb_ld_fp.data = v.c;
        end
      end
      1: begin
        exec_fp1.valid = 1'b1;
        exec_fp1.uop   = u;
        exec_fp1.src1  = v.a;
        exec_fp1.src2  = v.b;
        if (v.fu != FU_FDIV) flight[rob].due = cycle + (short_op(v) ? 2 : 3);
        if ($urandom_range(0, 9) == 0 && !wb_ld_fp.valid) begin
          wb_ld_fp.valid = 1'b1;
          exec_fp1.src2_bypass = 1'b1;
          exec_fp1.src2_port = ld_port;
          exec_fp1.src2 = $urandom();
          wb_ld_fp.data = v.b;
        end
      end
      default: begin
        exec_i2f.valid = 1'b1;
        exec_i2f.uop = u;
        exec_i2f.src1 = v.a;
        flight[rob].due = cycle + 3;
        if ($urandom_range(0, 4) == 0) begin
          int port;
          port = $urandom_range(0, NUM_INT_WB - 1);
          exec_i2f.src1_bypass = 1'b1;
          exec_i2f.src1_port = 3'(port);
          exec_i2f.src1 = $urandom();
          case (port)
            IWB_ALU0: wb_alu0.data = v.a;
            IWB_ALU1: wb_alu1.data = v.a;
            IWB_ALUBR: wb_alubr.data = v.a;
            IWB_LD: wb_ld.data = v.a;
            default: wb_shared.data = v.a;
          endcase
        end
      end
    endcase
  endtask

  function automatic string describe(int index);
    vector_t v;
    v = vectors[index];
    return $sformatf(
        "fu %0d op %0d fmt %0d imm %0d rm %0d frm %0d a %h b %h c %h",
        v.fu,
        v.op,
        v.fmt,
        v.imm,
        v.rm,
        v.frm,
        v.a,
        v.b,
        v.c
    );
  endfunction

  // results
  task automatic check_write(string port, logic valid, preg_t pdst, xlen_t data, logic int_port);
    int rob;
    vector_t v;
    if (!valid) return;
    rob = int'(pdst);
    checks++;
    if (!flight[rob].live || flight[rob].killed || flight[rob].written) begin
      $error("%s: write to p%0d with no live micro-op (live %0d killed %0d written %0d)", port,
             rob, flight[rob].live, flight[rob].killed, flight[rob].written);
      errors++;
      return;
    end
    v = vectors[flight[rob].index];
    flight[rob].written = 1'b1;
    if (flight[rob].due != 0 && flight[rob].due != cycle) begin
      $error("%s: p%0d written in cycle %0d, due %0d: %s", port, rob, cycle, flight[rob].due,
             describe(flight[rob].index));
      errors++;
    end
    if (int_port != v.int_dest || data !== v.expected) begin
      $error("%s: p%0d got %h expected %h: %s", port, rob, data, v.expected, describe(
             flight[rob].index));
      errors++;
    end
  endtask

  task automatic check_done(string port, logic valid, rob_id_t rob_id, logic [4:0] fflags);
    int rob;
    vector_t v;
    if (!valid) return;
    rob = int'(rob_id.idx);
    checks++;
    if (!flight[rob].live || flight[rob].killed || !flight[rob].written) begin
      $error("%s: completion of rob %0d (live %0d killed %0d written %0d)", port, rob,
             flight[rob].live, flight[rob].killed, flight[rob].written);
      errors++;
      return;
    end
    v = vectors[flight[rob].index];
    if (fflags !== v.flags) begin
      $error("%s: rob %0d flags %b expected %b: %s", port, rob, fflags, v.flags, describe(
             flight[rob].index));
      errors++;
    end
    flight[rob].live = 1'b0;
    outstanding--;
    completed++;
  endtask

  // kills
  task automatic apply_branch(logic mispredict, brtag_t tag);
    branch.valid = 1'b1;
    branch.mispredict = mispredict;
    branch.tag = tag;
    for (int r = 0; r < 256; r++) begin
      if (flight[r].live && !flight[r].killed && flight[r].brmask[tag] && mispredict) begin
        flight[r].killed = 1'b1;
        killed_count++;
        outstanding--;
      end
      flight[r].brmask[tag] = 1'b0;
    end
  endtask

  task automatic apply_flush();
    flush.valid = 1'b1;
    for (int r = 0; r < 256; r++) begin
      if (flight[r].live && !flight[r].killed) begin
        flight[r].killed = 1'b1;
        killed_count++;
        outstanding--;
      end
    end
  endtask

  task automatic kill_divide();
    brtag_t tags[$];
    for (int t = 0; t < NUM_CHECKPOINTS; t++) begin
      if (flight[div_rob].brmask[t]) tags.push_back(brtag_t'(t));
    end
    if (tags.size() != 0 && $urandom_range(0, 1) == 0) begin
      apply_branch(1'b1, tags[$urandom_range(0, tags.size()-1)]);
    end else begin
      apply_flush();
    end
    div_kills++;
    div_kill_cycle = cycle;
    div_restart_pending = 1'b1;
  endtask

  string path;
  int position;
  int kill_rate;
  int flush_rate;
  int div_kill_rate;
  int eager_div;
  int max_errors;
  int event_kind;

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    next_rob = 0;
    outstanding = 0;
    completed = 0;
    killed_count = 0;
    sent = 0;
    div_in_flight = 0;
    div_request_pending = 1'b0;
    div_latency_checks = 0;
    div_rob = -1;
    div_kills = 0;
    div_restart_pending = 1'b0;
    div_restarts = 0;
    div_restart_first = 0;
    div_restart_gap_min = 0;
    div_restart_gap_max = 0;
    foreach (flight[r])
    flight[r] = '{live: 1'b0, killed: 1'b0, index: 0, due: 0, written: 1'b0, brmask: '0};
    if (!$value$plusargs("vectors=%s", path)) path = "build/unit/fpu/vectors.txt";
    if (!$value$plusargs("kill_rate=%d", kill_rate)) kill_rate = 40;
    if (!$value$plusargs("flush_rate=%d", flush_rate)) flush_rate = 1;
    if (!$value$plusargs("div_kill_rate=%d", div_kill_rate)) div_kill_rate = 0;
    if (!$value$plusargs("eager_div=%d", eager_div)) eager_div = 0;
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
    load_vectors(path);

    csr.frm = '0;
    wakeup.fp_div_grant = 1'b0;
    branch.tag = '0;
    wb_alu0.data = '0;
    wb_alu1.data = '0;
    wb_alubr.data = '0;
    wb_ld.data = '0;
    wb_shared.data = '0;
    clear_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    position = 0;
    while (position < vectors.size() || outstanding > 0) begin
      @(posedge clk);
      #1 cycle++;
      clear_inputs();

      // branch resolution or a flush, applied below to the new micro-ops too
      event_kind = 0;
      if ($urandom_range(0, 999) < kill_rate) event_kind = 1;
      else if ($urandom_range(0, 4999) < flush_rate) event_kind = 2;

      // up to one micro-op per pipe, keeping the write slots apart
      for (int which = 0; which < 3 && position < vectors.size(); which++) begin
        vector_t v;
        int due;
        logic dyn_clash;
        v = vectors[position];
        if ($urandom_range(0, 3) == 0 && !(eager_div != 0 && v.fu == FU_FDIV)) continue;
        if (v.fu == FU_FMA && which != 0) continue;
        if (v.fu == FU_I2F && which != 2) continue;
        if (v.fu != FU_FMA && v.fu != FU_I2F && which != 1) continue;
        dyn_clash = v.rm == 3'd7 && (exec_fp0.valid && exec_fp0.uop.f.rm == 3'd7 ||
                                     exec_fp1.valid && exec_fp1.uop.f.rm == 3'd7) &&
            csr.frm != v.frm;
        if (dyn_clash) continue;
        if (v.fu == FU_FDIV) begin
          if (div_in_flight != 0 || exec_fp1.busy) continue;
        end else if (which != 0) begin
          due = cycle + (short_op(v) ? 2 : 3);
          if (v.int_dest ? fp1_int_slot.exists(due) : fp1_fp_slot.exists(due)) continue;
          if (v.int_dest) fp1_int_slot[due] = 1'b1;
          else fp1_fp_slot[due] = 1'b1;
        end
        if (v.fu == FU_FDIV) begin
          div_in_flight = 2;
          div_issue_cycle = cycle;
          div_issue_index = position;
          div_request_pending = 1'b1;
          div_rob = next_rob;
          if (div_restart_pending) begin
            if (div_restarts == 0 || cycle - div_kill_cycle < div_restart_gap_min)
              div_restart_gap_min = cycle - div_kill_cycle;
            if (cycle - div_kill_cycle > div_restart_gap_max)
              div_restart_gap_max = cycle - div_kill_cycle;
            if (cycle - div_kill_cycle == 1) div_restart_first++;
            div_restarts++;
            div_restart_pending = 1'b0;
          end
        end
        issue(position, which);
        position++;
      end
      if (div_in_flight != 0) div_in_flight--;
      if (event_kind == 1) begin
        apply_branch($urandom_range(0, 3) == 0, brtag_t'($urandom_range(0, NUM_CHECKPOINTS - 1)));
      end else if (event_kind == 2) begin
        apply_flush();
      end

      // kill the divide at any point before its write, its own write cycle included
      if (div_kill_rate != 0 && event_kind == 0 && div_rob >= 0 && flight[div_rob].live &&
          !flight[div_rob].killed && !flight[div_rob].written &&
          $urandom_range(
              0, 999
          ) < div_kill_rate) begin
        kill_divide();
      end

      // divider slot: grant most requests, reserving the write six cycles on
      #1;
      if (wakeup.fp_div_request && div_request_pending) begin
        div_request_pending = 1'b0;
        div_latency_checks++;
        checks++;
        if (cycle - div_issue_cycle + 6 != expected_div_latency(vectors[div_issue_index])) begin
          $error("divider latency %0d, expected %0d: %s", cycle - div_issue_cycle + 6,
                 expected_div_latency(vectors[div_issue_index]), describe(div_issue_index));
          errors++;
        end
      end
      wakeup.fp_div_grant = 1'b0;
      if (wakeup.fp_div_request && !fp1_fp_slot.exists(
              cycle + 6
          ) && $urandom_range(
              0, 3
          ) != 0) begin
        wakeup.fp_div_grant  = 1'b1;
        fp1_fp_slot[cycle+6] = 1'b1;
        if (flight[int'(wakeup.fp_div_pdst)].live) flight[int'(wakeup.fp_div_pdst)].due = cycle + 6;
      end

      // this cycle's results
      #1;
      check_write("wb_fp0", wb_fp0.valid, wb_fp0.pdst, wb_fp0.data, 1'b0);
      check_write("wb_fp1", wb_fp1.valid, wb_fp1.pdst, wb_fp1.data, 1'b0);
      check_write("wb_fp1_int", wb_fp1_int.valid, wb_fp1_int.pdst, wb_fp1_int.data, 1'b1);
      check_done("done_fp0", done_fp0.valid, done_fp0.rob, done_fp0.fflags);
      check_done("done_fp1", done_fp1.valid, done_fp1.rob, done_fp1.fflags);

      if (cycle > 40 * vectors.size() + 1000) begin
        $error("time-out with %0d micro-ops outstanding", outstanding);
        for (int r = 0; r < 256; r++) begin
          if (flight[r].live && !flight[r].killed) begin
            $display("  rob %0d written %0d due %0d: %s", r, flight[r].written, flight[r].due,
                     describe(flight[r].index));
          end
        end
        errors++;
        break;
      end
      if (errors > max_errors) break;
    end

    repeat (30) @(posedge clk);
    $display("tb_fpu: %0d sent, %0d completed, %0d killed, %0d checks, %0d errors", sent,
             completed, killed_count, checks, errors);
    $display("tb_fpu: %0d divider latencies checked", div_latency_checks);
    if (div_kill_rate != 0) begin
      $display(
          "tb_fpu: %0d divides killed, %0d followed by a divide, %0d of them in the next cycle",
          div_kills, div_restarts, div_restart_first);
      $display("tb_fpu: %0d to %0d cycles from the kill to the next divide", div_restart_gap_min,
               div_restart_gap_max);
      if (div_restarts == 0) begin
        $error("no divide was started after a killed one");
        errors++;
      end
    end
    if (completed + killed_count != sent) begin
      $error("%0d micro-ops neither completed nor killed", sent - completed - killed_count);
      errors++;
    end
    if (errors == 0 && checks > 0) $display("PASS tb_fpu");
    else $fatal(1, "FAIL tb_fpu");
    $finish;
  end

endmodule
