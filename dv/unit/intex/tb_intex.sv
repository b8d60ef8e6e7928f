module tb_intex;
  import dgf_pkg::*;

  logic clk;
  logic rst_n;
  int   errors;
  int   checks;

  dgf_exec_if exec_alu0 ();
  dgf_exec_if exec_alu1 ();
  dgf_exec_if exec_alubr ();
  dgf_exec_if exec_muldiv ();
  dgf_wb_if wb_alu0 ();
  dgf_wb_if wb_alu1 ();
  dgf_wb_if wb_alubr ();
  dgf_wb_if wb_shared ();
  dgf_wb_if wb_fp1_int ();
  dgf_wb_if wb_ld ();
  dgf_complete_if done_alu0 ();
  dgf_complete_if done_alu1 ();
  dgf_complete_if done_alubr ();
  dgf_complete_if done_muldiv ();
  dgf_branch_if branch ();
  dgf_csr_access_if csr_access ();
  dgf_wakeup_if wakeup ();
  dgf_flush_if flush ();

  dgf_intex dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .exec_alu0  (exec_alu0.pipe),
      .exec_alu1  (exec_alu1.pipe),
      .exec_alubr (exec_alubr.pipe),
      .exec_muldiv(exec_muldiv.pipe),
      .wb_alu0    (wb_alu0.source),
      .wb_alu1    (wb_alu1.source),
      .wb_alubr   (wb_alubr.source),
      .wb_shared  (wb_shared.source),
      .wb_fp1_int (wb_fp1_int.sink),
      .wb_ld      (wb_ld.sink),
      .done_alu0  (done_alu0.source),
      .done_alu1  (done_alu1.source),
      .done_alubr (done_alubr.source),
      .done_muldiv(done_muldiv.source),
      .branch     (branch.source),
      .csr_access (csr_access.pipe),
      .wakeup     (wakeup.intdiv),
      .flush      (flush.sink)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic expect_equal(string what, xlen_t got, xlen_t want);
    checks++;
    if (got !== want) fail($sformatf("%s: got %h want %h", what, got, want));
  endtask

  // reference model, written from the instruction set manual
  function automatic xlen_t sext32(logic [31:0] w);
    return {{32{w[31]}}, w};
  endfunction

  function automatic xlen_t model_alu(alu_op_e op, xlen_t a, xlen_t b, xlen_t pc);
    logic [31:0] aw;
    int n;
    longint signed sa;
    longint signed sb;
    aw = a[31:0];
    sa = a;
    sb = b;
    case (op)
      ALU_ADD: return a + b;
      ALU_SUB: return a - b;
      ALU_SLL: return a << b[5:0];
      ALU_SLT: return (sa < sb) ? 64'd1 : 64'd0;
      ALU_SLTU: return (a < b) ? 64'd1 : 64'd0;
      ALU_XOR: return a ^ b;
      ALU_SRL: return a >> b[5:0];
      ALU_SRA: return sa >>> b[5:0];
      ALU_OR: return a | b;
      ALU_AND: return a & b;
      ALU_ADDW: return sext32(aw + b[31:0]);
      ALU_SUBW: return sext32(aw - b[31:0]);
      ALU_SLLW: return sext32(aw << b[4:0]);
      ALU_SRLW: return sext32(aw >> b[4:0]);
      ALU_SRAW: return sext32($signed(aw) >>> b[4:0]);
      ALU_AUIPC: return pc + b;
      ALU_SH1ADD: return b + a * 2;
      ALU_SH2ADD: return b + a * 4;
      ALU_SH3ADD: return b + a * 8;
      ALU_ADDUW: return b + {32'd0, aw};
      ALU_SH1ADDUW: return b + {32'd0, aw} * 2;
      ALU_SH2ADDUW: return b + {32'd0, aw} * 4;
      ALU_SH3ADDUW: return b + {32'd0, aw} * 8;
      ALU_SLLIUW: return {32'd0, aw} << b[5:0];
      ALU_ANDN: return a & ~b;
      ALU_ORN: return a | ~b;
      ALU_XNOR: return a ~^ b;
      ALU_CLZ: begin
        n = 0;
        while (n < 64 && !a[63-n]) n++;
        return xlen_t'(n);
      end
      ALU_CLZW: begin
        n = 0;
        while (n < 32 && !aw[31-n]) n++;
        return xlen_t'(n);
      end
      ALU_CTZ: begin
        n = 0;
        while (n < 64 && !a[n]) n++;
        return xlen_t'(n);
      end
      ALU_CTZW: begin
        n = 0;
        while (n < 32 && !aw[n]) n++;
        return xlen_t'(n);
      end
      ALU_CPOP: return xlen_t'($countones(a));
      ALU_CPOPW: return xlen_t'($countones(aw));
      ALU_MAX: return (sa < sb) ? b : a;
      ALU_MAXU: return (a < b) ? b : a;
      ALU_MIN: return (sa < sb) ? a : b;
      ALU_MINU: return (a < b) ? a : b;
      ALU_SEXTB: return xlen_t'(longint'($signed(a[7:0])));
      ALU_SEXTH: return xlen_t'(longint'($signed(a[15:0])));
      ALU_ZEXTH: return xlen_t'(a[15:0]);
      ALU_ROL: return (a << b[5:0]) | (b[5:0] == 0 ? 64'd0 : a >> (64 - b[5:0]));
      ALU_ROLW: return sext32((aw << b[4:0]) | (b[4:0] == 0 ? 32'd0 : aw >> (32 - b[4:0])));
      ALU_ROR: return (a >> b[5:0]) | (b[5:0] == 0 ? 64'd0 : a << (64 - b[5:0]));
      ALU_RORW: return sext32((aw >> b[4:0]) | (b[4:0] == 0 ? 32'd0 : aw << (32 - b[4:0])));
      ALU_ORCB: begin
        xlen_t r;
        for (int i = 0; i < 8; i++) r[8*i+:8] = (a[8*i+:8] != 0) ? 8'hff : 8'h00;
        return r;
      end
      ALU_REV8: return {<<8{a}};
      default: return 'x;
    endcase
  endfunction

  function automatic xlen_t model_md(md_op_e op, xlen_t a, xlen_t b);
    logic signed [127:0] wide;
    logic [31:0] aw;
    logic [31:0] bw;
    aw = a[31:0];
    bw = b[31:0];
    case (op)
      MD_MUL:   return a * b;
      MD_MULW:  return sext32(aw * bw);
      MD_MULH: begin
        wide = $signed({{64{a[63]}}, a}) * $signed({{64{b[63]}}, b});
        return wide[127:64];
      end
      MD_MULHSU: begin
        wide = $signed({{64{a[63]}}, a}) * $signed({64'd0, b});
        return wide[127:64];
      end
      MD_MULHU: begin
        wide = {64'd0, a} * {64'd0, b};
        return wide[127:64];
      end
      MD_DIV: begin
        if (b == 0) return '1;
        if (a == 64'h8000_0000_0000_0000 && b == '1) return a;
        return $signed(a) / $signed(b);
      end
      MD_DIVU:  return (b == 0) ? '1 : a / b;
      MD_REM: begin
        if (b == 0) return a;
        if (a == 64'h8000_0000_0000_0000 && b == '1) return 0;
        return $signed(a) % $signed(b);
      end
      MD_REMU:  return (b == 0) ? a : a % b;
      MD_DIVW: begin
        if (bw == 0) return '1;
        if (aw == 32'h8000_0000 && bw == '1) return sext32(aw);
        return sext32($signed(aw) / $signed(bw));
      end
      MD_DIVUW: return (bw == 0) ? '1 : sext32(aw / bw);
      MD_REMW: begin
        if (bw == 0) return sext32(aw);
        if (aw == 32'h8000_0000 && bw == '1) return 0;
        return sext32($signed(aw) % $signed(bw));
      end
      MD_REMUW: return (bw == 0) ? sext32(aw) : sext32(aw % bw);
      default:  return 'x;
    endcase
  endfunction

  function automatic logic [31:0] sext12(logic [11:0] value);
    return {{20{value[11]}}, value};
  endfunction

  function automatic xlen_t corner();
    case ($urandom_range(
        0, 11
    ))
      0: return 0;
      1: return '1;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h7fff_ffff_ffff_ffff;
      4: return xlen_t'($urandom_range(0, 15));
      5: return 64'hffff_ffff_8000_0000;
      6: return 64'h0000_0000_7fff_ffff;
      7: return 64'h0000_0000_ffff_ffff;
      8: return {$urandom, $urandom} >> $urandom_range(0, 63);
      9: return -xlen_t'($urandom_range(1, 100));
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function automatic uop_t make_uop(fu_e fu, op_t op, logic use_imm, logic [31:0] imm, preg_t pdst,
                                    int rob);
    uop_t u;
    u = '0;
    u.f.fu = fu;
    u.f.op = op;
    u.f.imm = imm;
    u.psrc1_valid = 1'b1;
    u.psrc1 = 8'd1;
    u.psrc2_valid = !use_imm;
    u.psrc2 = 8'd2;
    u.pdst_valid = pdst != 0;
    u.pdst = pdst;
    u.rob = rob_id_t'(rob);
    return u;
  endfunction

  // idle drive
  task automatic idle_exec(virtual dgf_exec_if e);
    e.valid = 1'b0;
    e.uop = '0;
    e.src1 = '0;
    e.src2 = '0;
    e.src3 = '0;
    e.src1_bypass = 1'b0;
    e.src2_bypass = 1'b0;
    e.src3_bypass = 1'b0;
    e.src1_port = '0;
    e.src2_port = '0;
    e.src3_port = '0;
  endtask

  virtual dgf_exec_if v_alu0 = exec_alu0;
  virtual dgf_exec_if v_alu1 = exec_alu1;
  virtual dgf_exec_if v_alubr = exec_alubr;
  virtual dgf_exec_if v_muldiv = exec_muldiv;

  // csr file stand-in
  xlen_t csr_value;
  always_ff @(posedge clk) begin
    csr_access.read_data <= csr_value ^ xlen_t'(csr_access.read_addr);
    csr_access.read_illegal <= csr_access.read_valid && csr_access.read_addr == 12'hC00 &&
        csr_access.read_write_intent;
  end

  // divider grants, withheld at random to exercise the retry
  logic grant_enable;
  assign wakeup.int_div_grant = wakeup.int_div_request && grant_enable;

  initial begin
    wb_fp1_int.valid = 1'b0;
    wb_fp1_int.pdst = '0;
    wb_fp1_int.data = '0;
    wb_ld.valid = 1'b0;
    wb_ld.pdst = '0;
    wb_ld.data = '0;
    flush.valid = 1'b0;
    flush.pc = '0;
    csr_value = 64'h1234_5678_9abc_def0;
    grant_enable = 1'b1;
    idle_exec(v_alu0);
    idle_exec(v_alu1);
    idle_exec(v_alubr);
    idle_exec(v_muldiv);
  end


  // branch reference
  typedef struct {
    logic   taken;
    vaddr_t target;
    xlen_t  full;
    vaddr_t redirect;
    logic   mispredict;
    xlen_t  link;
  } branch_result_t;

  function automatic vaddr_t canonical(xlen_t v);
    vaddr_t r;
    r.addr = v[47:0];
    r.invalid = (v[63:47] != '0) && (v[63:47] != '1);
    return r;
  endfunction

  function automatic branch_result_t model_branch(uop_t u, xlen_t a, xlen_t b);
    branch_result_t r;
    xlen_t pc;
    xlen_t next;
    xlen_t target;
    xlen_t cmp;
    pc   = {{16{u.pc.addr[47]}}, u.pc.addr};
    next = pc + (u.f.rvc ? 2 : 4);
    if (u.f.fuse != FUSE_NONE) next = next + (u.f.rvc2 ? 2 : 4);
    cmp = model_alu(alu_op_e'(u.f.op), a, u.psrc2_valid ? b : sext32(u.f.imm), pc);
    case (u.f.br_cond)
      BR_EQ: r.taken = a == b;
      BR_NE: r.taken = a != b;
      BR_LT: r.taken = $signed(a) < $signed(b);
      BR_GE: r.taken = !($signed(a) < $signed(b));
      BR_LTU: r.taken = a < b;
      BR_GEU: r.taken = !(a < b);
      BR_CMP_EQZ: r.taken = cmp == 0;
      BR_CMP_NEZ: r.taken = cmp != 0;
      default: r.taken = 1'b1;
    endcase
    if (u.f.fuse == FUSE_AUIPC_JALR) target = (pc + sext32(u.f.imm)) & ~64'd1;
    else if (u.f.br_cond == BR_JALR) target = (a + sext32(u.f.imm)) & ~64'd1;
    else target = pc + xlen_t'(longint'($signed(u.f.br_offset)));
    r.target   = canonical(target);
    r.full     = target;
    r.redirect = r.taken ? r.target : canonical(next);
    if (u.f.br_cond == BR_JALR && u.f.fuse != FUSE_AUIPC_JALR) begin
      r.mispredict = !u.pred.taken || u.pred.target != r.target;
    end else begin
      r.mispredict = (r.taken != u.pred.taken) || (r.taken && u.pred.target != r.target);
    end
    r.link = (u.f.fuse == FUSE_CMP_BRANCH) ? cmp : next;
    return r;
  endfunction

  // per-cycle record of what was driven
  typedef struct {
    logic  valid;
    uop_t  uop;
    xlen_t result;
  } alu_slot_t;

  alu_slot_t      slot_now            [3];
  alu_slot_t      slot_last           [3];
  logic           branch_now;
  logic           branch_last;
  logic           branch_last2;
  branch_result_t branch_result_now;
  branch_result_t branch_result_last;
  uop_t           branch_uop_now;
  uop_t           branch_uop_last;
  uop_t           branch_uop_last2;
  branch_result_t branch_result_last2;
  xlen_t          ld_data_now;

  function automatic logic kills(logic valid, branch_result_t r, uop_t br, uop_t victim);
    return valid && r.mispredict && victim.brmask[br.brtag];
  endfunction

  // alu, zba, zbb and branches, with back-to-back bypassing and kills
  task automatic test_alu(int cycles);
    alu_op_e  ops  [$];
    br_cond_e conds[6] = '{BR_EQ, BR_NE, BR_LT, BR_GE, BR_LTU, BR_GEU};
    for (int o = ALU_ADD; o <= ALU_REV8; o++) ops.push_back(alu_op_e'(o));
    for (int p = 0; p < 3; p++) begin
      slot_now[p].valid  = 1'b0;
      slot_last[p].valid = 1'b0;
    end
    branch_now   = 1'b0;
    branch_last  = 1'b0;
    branch_last2 = 1'b0;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      // results of the previous cycle's micro-ops
      for (int p = 0; p < 3; p++) begin
        logic  want;
        logic  got_valid;
        preg_t got_pdst;
        xlen_t got_data;
        logic  got_done;
        case (p)
          0: begin
            got_valid = wb_alu0.valid;
            got_pdst  = wb_alu0.pdst;
            got_data  = wb_alu0.data;
            got_done  = done_alu0.valid;
          end
          1: begin
            got_valid = wb_alu1.valid;
            got_pdst  = wb_alu1.pdst;
            got_data  = wb_alu1.data;
            got_done  = done_alu1.valid;
          end
          default: begin
            got_valid = wb_alubr.valid;
            got_pdst  = wb_alubr.pdst;
            got_data  = wb_alubr.data;
            got_done  = done_alubr.valid;
          end
        endcase
        want = slot_now[p].valid &&
            !kills(branch_last, branch_result_last, branch_uop_last, slot_now[p].uop) &&
            !kills(branch_now, branch_result_now, branch_uop_now, slot_now[p].uop);
        checks++;
        if (got_done !== want) fail($sformatf("pipe %0d done %b want %b", p, got_done, want));
        if (got_valid !== (want && slot_now[p].uop.pdst_valid)) begin
          fail($sformatf("pipe %0d wb valid %b want %b", p, got_valid, want));
        end
        if (want && slot_now[p].uop.pdst_valid) begin
          alu_op_e op;
          op = alu_op_e'(slot_now[p].uop.f.op);
          expect_equal($sformatf("pipe %0d op %s", p, op.name()), got_data, slot_now[p].result);
          expect_equal("pdst", xlen_t'(got_pdst), xlen_t'(slot_now[p].uop.pdst));
        end
      end
      begin
        logic want;
        want = branch_now &&
            !kills(branch_last, branch_result_last, branch_uop_last, branch_uop_now);
        checks++;
        if (branch.valid !== want) fail($sformatf("branch valid %b want %b", branch.valid, want));
        if (want) begin
          expect_equal("branch tag", xlen_t'(branch.tag), xlen_t'(branch_uop_now.brtag));
          expect_equal("mispredict", xlen_t'(branch.mispredict),
                       xlen_t'(branch_result_now.mispredict));
          expect_equal("taken", xlen_t'(branch.taken), xlen_t'(branch_result_now.taken));
          expect_equal("target", xlen_t'(branch.target), xlen_t'(branch_result_now.target));
          if (branch_result_now.mispredict) begin
            expect_equal("redirect", xlen_t'(branch.redirect_pc),
                         xlen_t'(branch_result_now.redirect));
          end
          expect_equal("done taken", xlen_t'(done_alubr.taken), xlen_t'(branch_result_now.taken));
          if (branch_result_now.taken) begin
            expect_equal("full target", done_alubr.tval, branch_result_now.full);
          end
        end
      end

      // the previous cycle's state becomes history
      branch_last2 = branch_last;
      branch_result_last2 = branch_result_last;
      branch_uop_last2 = branch_uop_last;
      branch_last = branch_now &&
          !kills(branch_last2, branch_result_last2, branch_uop_last2, branch_uop_now);
      branch_result_last = branch_result_now;
      branch_uop_last = branch_uop_now;
      for (int p = 0; p < 3; p++) slot_last[p] = slot_now[p];

      // new micro-ops
      ld_data_now = corner();
      wb_ld.data  = ld_data_now;
      for (int p = 0; p < 3; p++) begin
        virtual dgf_exec_if e;
        uop_t u;
        xlen_t a;
        xlen_t b;
        logic use_imm;
        logic [31:0] imm;
        int choice;
        if (p == 0) e = v_alu0;
        else if (p == 1) e = v_alu1;
        else e = v_alubr;
        use_imm = $urandom_range(0, 3) == 0;
        imm = $urandom_range(0, 1) ? $urandom : sext12(12'($urandom));
        u = make_uop(
            FU_ALU,
            op_t'(ops[$urandom_range(
                0, ops.size()-1
            )]),
            use_imm,
            imm,
            preg_t'($urandom_range(
                0, 143
            )),
            cycle
        );
        u.pc = '{invalid: 1'b0, addr: {$urandom, $urandom}};
        u.brtag = brtag_t'(p == 2 ? cycle % NUM_CHECKPOINTS : 0);
        if (branch_now && $urandom_range(0, 1)) u.brmask[branch_uop_now.brtag] = 1'b1;
        a = corner();
        b = corner();
        e.valid = $urandom_range(0, 7) != 0;
        e.src1 = a;
        e.src2 = b;
        e.src1_bypass = 1'b0;
        e.src2_bypass = 1'b0;
        choice = $urandom_range(0, 5);
        // back-to-back dependent operations take the previous result in EX
        if (choice < 3 && slot_last[choice].valid && slot_last[choice].uop.pdst_valid && !kills(
                branch_last2, branch_result_last2, branch_uop_last2, slot_last[choice].uop
            ) && !kills(
                branch_last, branch_result_last, branch_uop_last, slot_last[choice].uop
            )) begin
          e.src1_bypass = 1'b1;
          e.src1_port = 3'(choice);
          e.src1 = corner();
        end else if (choice == 3) begin
          e.src1_bypass = 1'b1;
          e.src1_port = 3'(IWB_LD);
          e.src1 = corner();
        end
        if (e.src1_bypass)
          a = (e.src1_port == 3'(IWB_LD)) ? ld_data_now : slot_last[e.src1_port].result;
        if (p == 2 && $urandom_range(0, 1)) begin
          // a conditional branch, a fused compare and branch, or a jump
          int kind;
          logic [12:0] offset;
          kind = $urandom_range(0, 3);
          offset = 13'($urandom);
          u.f.fu = FU_BRANCH;
          u.brtag_valid = 1'b1;
          u.f.br_offset = {{8{offset[12]}}, offset[12:1], 1'b0};
          u.f.rvc = $urandom_range(0, 1);
          if (kind == 0) begin
            u.f.fuse = FUSE_CMP_BRANCH;
            u.f.op = op_t'($urandom_range(0, 1) ? ALU_SLT : ALU_SLTU);
            u.f.br_cond = $urandom_range(0, 1) ? BR_CMP_NEZ : BR_CMP_EQZ;
            u.f.rvc2 = 1'b0;
          end else if (kind == 1) begin
            u.f.br_cond = BR_JALR;
            u.psrc2_valid = 1'b0;
            u.f.imm = sext12(12'($urandom));
          end else begin
            u.f.br_cond   = conds[$urandom_range(0, 5)];
            u.psrc2_valid = 1'b1;
            if ($urandom_range(0, 3) == 0) b = a;
          end
          u.pred.taken = $urandom_range(0, 1);
          u.pred.brq_valid = 1'b1;
          u.pred.brq = brq_idx_t'(cycle);
          branch_result_now = model_branch(u, a, b);
          u.pred.target = ($urandom_range(0, 2) != 0) ? branch_result_now.target :
              canonical({$urandom, $urandom});
          branch_result_now = model_branch(u, a, b);
        end
        e.src2 = (p == 2 && e.src1_bypass) ? b : b;
        e.uop = u;
        slot_now[p].valid = e.valid;
        slot_now[p].uop = u;
        if (u.f.fu == FU_BRANCH) begin
          slot_now[p].result = branch_result_now.link;
        end else begin
          slot_now[p].result = model_alu(alu_op_e'(u.f.op), a, use_imm ? sext32(imm) : b,
                                         {{16{u.pc.addr[47]}}, u.pc.addr});
        end
        if (p == 2) branch_now = e.valid && u.f.fu == FU_BRANCH;
        if (p == 2) branch_uop_now = u;
      end
    end
    @(negedge clk);
    idle_exec(v_alu0);
    idle_exec(v_alu1);
    idle_exec(v_alubr);
    repeat (3) @(negedge clk);
  endtask

  // multiplier: one a cycle, results three cycles later on the shared port
  task automatic test_mul(int count);
    xlen_t expected[$];
    int    due[$];
    preg_t pdsts[$];
    md_op_e mops[5] = '{MD_MUL, MD_MULH, MD_MULHSU, MD_MULHU, MD_MULW};
    int cycle;
    cycle = 0;
    while (count > 0 || expected.size() > 0) begin
      @(negedge clk);
      if (due.size() > 0 && due[0] == cycle) begin
        checks++;
        if (!wb_shared.valid || !done_muldiv.valid) fail("multiply result missing");
        expect_equal("mul", wb_shared.data, expected[0]);
        expect_equal("mul pdst", xlen_t'(wb_shared.pdst), xlen_t'(pdsts[0]));
        void'(expected.pop_front());
        void'(due.pop_front());
        void'(pdsts.pop_front());
      end else begin
        checks++;
        if (wb_shared.valid) fail("unexpected shared write");
      end
      exec_muldiv.valid = 1'b0;
      if (count > 0 && $urandom_range(0, 3) != 0) begin
        uop_t  u;
        xlen_t a;
        xlen_t b;
        u = make_uop(
            FU_MUL,
            op_t'(mops[$urandom_range(
                0, 4
            )]),
            1'b0,
            '0,
            preg_t'($urandom_range(
                1, 143
            )),
            cycle
        );
        a = corner();
        b = corner();
        exec_muldiv.valid = 1'b1;
        exec_muldiv.uop = u;
        exec_muldiv.src1 = a;
        exec_muldiv.src2 = b;
        expected.push_back(model_md(md_op_e'(u.f.op), a, b));
        due.push_back(cycle + 3);
        pdsts.push_back(u.pdst);
        count--;
      end
      cycle++;
    end
    @(negedge clk);
    exec_muldiv.valid = 1'b0;
  endtask

  // divider: one at a time; the write comes six cycles after the grant
  int div_latency_short;
  int div_latency_long;
  bit grant_random = 1'b1;

  function automatic int significant_bits(xlen_t value);
    for (int i = XLEN - 1; i >= 0; i--) if (value[i]) return i + 1;
    return 0;
  endfunction

  // the specification's latency with the slot granted at the first request
  function automatic int expected_div_latency(md_op_e op, xlen_t a, xlen_t b);
    logic word;
    logic signed_op;
    xlen_t x;
    xlen_t y;
    int quotient_bits;
    word = op inside {MD_DIVW, MD_DIVUW, MD_REMW, MD_REMUW};
    signed_op = op inside {MD_DIV, MD_REM, MD_DIVW, MD_REMW};
    x = word ? (signed_op ? sext32(a[31:0]) : {32'd0, a[31:0]}) : a;
    y = word ? (signed_op ? sext32(b[31:0]) : {32'd0, b[31:0]}) : b;
    if (signed_op && x[XLEN-1]) x = -x;
    if (signed_op && y[XLEN-1]) y = -y;
    if (y == 0 || significant_bits(x) < significant_bits(y)) return 9;
    quotient_bits = significant_bits(x) - significant_bits(y) + 1;
    return (6 + quotient_bits / 4 > 9) ? 6 + quotient_bits / 4 : 9;
  endfunction

  task automatic run_div(md_op_e op, xlen_t a, xlen_t b, output int latency, input bit given = 1'b0,
                         input xlen_t given_want = '0);
    uop_t u;
    int cycle;
    int grant_cycle;
    xlen_t want;
    u = make_uop(FU_DIV, op_t'(op), 1'b0, '0, preg_t'($urandom_range(1, 143)), 7);
    want = given ? given_want : model_md(op, a, b);
    @(negedge clk);
    exec_muldiv.valid = 1'b1;
    exec_muldiv.uop   = u;
    exec_muldiv.src1  = a;
    exec_muldiv.src2  = b;
    @(negedge clk);
    exec_muldiv.valid = 1'b0;
    checks++;
    if (!exec_muldiv.busy) fail("divider not busy after start");
    cycle = 1;
    grant_cycle = -1;
    while (!wb_shared.valid) begin
      grant_enable = !grant_random || $urandom_range(0, 3) != 0;
      #1;
      if (wakeup.int_div_request && wakeup.int_div_grant) begin
        grant_cycle = cycle;
        expect_equal("div request pdst", xlen_t'(wakeup.int_div_pdst), xlen_t'(u.pdst));
      end
      @(negedge clk);
      cycle++;
      if (cycle > 80) begin
        fail("divide never finished");
        return;
      end
    end
    grant_enable = 1'b1;
    expect_equal($sformatf("%s %h %h", op.name(), a, b), wb_shared.data, want);
    expect_equal("write six cycles after the grant", xlen_t'(cycle - grant_cycle), 64'd6);
    checks++;
    if (!done_muldiv.valid) fail("divide not completed");
    latency = cycle;
    @(negedge clk);
    checks++;
    if (exec_muldiv.busy) fail("divider still busy after its write");
  endtask

  task automatic test_div(int count);
    md_op_e dops[8] = '{MD_DIV, MD_DIVU, MD_REM, MD_REMU, MD_DIVW, MD_DIVUW, MD_REMW, MD_REMUW};
    int latency;
    xlen_t corners[6] = '{
        0,
        '1,
        64'h8000_0000_0000_0000,
        64'h7fff_ffff_ffff_ffff,
        1,
        64'hffff_ffff_8000_0000
    };
    // every corner pair
    foreach (dops[o]) begin
      foreach (corners[i]) begin
        foreach (corners[j]) run_div(dops[o], corners[i], corners[j], latency);
      end
    end
    for (int n = 0; n < count; n++) begin
      run_div(dops[$urandom_range(0, 7)], corner(), corner(), latency);
    end
    // exact multiples, so that a remainder of either sign is zero
    for (int n = 0; n < 100; n++) begin
      xlen_t divisor;
      xlen_t multiple;
      divisor  = corner();
      multiple = $urandom_range(0, 1) ? xlen_t'($urandom) : -xlen_t'($urandom_range(0, 1000));
      run_div(dops[$urandom_range(0, 7)], divisor * multiple, divisor, latency);
    end
    // early exit: a short dividend finishes sooner than a full-width one
    grant_random = 1'b0;
    run_div(MD_DIVU, 64'd100, 64'd7, div_latency_short);
    run_div(MD_DIVU, 64'hffff_ffff_ffff_fff0, 64'd7, div_latency_long);
    // latency over operand lengths, every slot granted at once
    for (int n = 0; n < 200; n++) begin
      md_op_e op;
      xlen_t  a;
      xlen_t  b;
      op = dops[$urandom_range(0, 7)];
      a  = {$urandom, $urandom} >> $urandom_range(0, 63);
      b  = {$urandom, $urandom} >> $urandom_range(0, 63);
      if (n % 50 == 0) a = 64'h8000_0000_0000_0000 >> (n / 50);
      run_div(op, a, b, latency);
      expect_equal($sformatf("latency of %s %h %h", op.name(), a, b), xlen_t'(latency),
                   xlen_t'(expected_div_latency(op, a, b)));
    end
    grant_random = 1'b1;
    $display("divide latency from EX to write: short %0d, full width %0d", div_latency_short,
             div_latency_long);
    checks++;
    if (div_latency_short >= div_latency_long) fail("no early exit on a short dividend");
  endtask

  // divisors at the edges of the digit table's intervals, from the vector file
  task automatic test_div_vectors();
    md_op_e dops[8] = '{MD_DIV, MD_DIVU, MD_REM, MD_REMU, MD_DIVW, MD_DIVUW, MD_REMW, MD_REMUW};
    string path;
    int fd;
    int count;
    int op;
    int latency;
    xlen_t a;
    xlen_t b;
    xlen_t want;
    xlen_t model;
    if (!$value$plusargs("div_vectors=%s", path)) path = "build/unit/intex/div_vectors.txt";
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    if ($fscanf(fd, "%d", count) != 1) $fatal(1, "bad vector file header");
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%d %h %h %h", op, a, b, want) != 4) $fatal(1, "bad vector line %0d", i + 2);
      // the generator and the testbench model must agree before the divider is judged
      model = model_md(dops[op], a, b);
      expect_equal($sformatf("reference models on %s %h %h", dops[op].name(), a, b), model, want);
      run_div(dops[op], a, b, latency, 1'b1, want);
    end
    $fclose(fd);
    $display("tb_intex: %0d divide vectors from %s", count, path);
  endtask

  // csr read-modify-write through the rob's port
  task automatic test_csr();
    csr_op_e cops[3] = '{CSR_RW, CSR_RS, CSR_RC};
    for (int n = 0; n < 60; n++) begin
      uop_t  u;
      xlen_t rs1;
      xlen_t old;
      xlen_t want_new;
      logic  imm_form;
      logic  illegal;
      logic  intent;
      u = make_uop(FU_CSR, op_t'(cops[n%3]), 1'b1, '0, preg_t'($urandom_range(1, 143)), n);
      u.f.csr_addr = ($urandom_range(0, 3) == 0) ? 12'hC00 : 12'($urandom);
      imm_form = $urandom_range(0, 1);
      u.f.imm = {26'd0, imm_form, 5'($urandom_range(0, 2))};
      // a zero idiom leaves a nonzero rs1 field on the zero register
      u.psrc1 = (imm_form || u.f.imm[4:0] == 0) ? '0 : preg_t'($urandom_range(0, 3));
      rs1 = corner();
      old = csr_value ^ xlen_t'(u.f.csr_addr);
      if (imm_form) rs1 = xlen_t'(u.f.imm[4:0]);
      else if (u.psrc1 == 0) rs1 = '0;
      intent  = (n % 3 == 0) || u.f.imm[4:0] != 0;
      illegal = u.f.csr_addr == 12'hC00 && intent;
      case (cops[n%3])
        CSR_RW:  want_new = rs1;
        CSR_RS:  want_new = old | rs1;
        default: want_new = old & ~rs1;
      endcase
      @(negedge clk);
      exec_alubr.valid = 1'b1;
      exec_alubr.uop = u;
      exec_alubr.src1 = imm_form ? 64'hdead : rs1;
      exec_alubr.src1_bypass = 1'b0;
      @(negedge clk);
      exec_alubr.valid = 1'b0;
      checks++;
      if (done_alubr.valid) fail("csr completed after one cycle");
      @(negedge clk);
      checks++;
      if (!done_alubr.valid) fail("csr not completed two cycles after EX");
      expect_equal("csr illegal", xlen_t'(done_alubr.exc.valid), xlen_t'(illegal));
      if (!illegal) begin
        expect_equal("csr old value", wb_alubr.data, old);
        expect_equal("csr write", xlen_t'(csr_access.write_valid), xlen_t'(intent));
        if (intent) expect_equal("csr new value", csr_access.write_data, want_new);
      end else begin
        expect_equal("no csr write", xlen_t'(csr_access.write_valid), 0);
      end
    end
  endtask

  // sfence passes its rs1 value to the rob; fp1's integer results pass
  // straight through to the shared write port
  task automatic test_sfence_and_fp1();
    for (int n = 0; n < 20; n++) begin
      uop_t  u;
      xlen_t value;
      value = corner();
      u = make_uop(FU_SYSTEM, op_t'(SYS_SFENCE_VMA), 1'b1, '0, '0, 40 + n);
      @(negedge clk);
      exec_alubr.valid = 1'b1;
      exec_alubr.uop = u;
      exec_alubr.src1 = value;
      exec_alubr.src1_bypass = 1'b0;
      wb_fp1_int.valid = 1'b1;
      wb_fp1_int.pdst = preg_t'($urandom_range(1, 143));
      wb_fp1_int.data = corner();
      #1;
      checks++;
      if (!wb_shared.valid || wb_shared.pdst != wb_fp1_int.pdst)
        fail("fp1 result not on the shared port");
      expect_equal("fp1 integer result", wb_shared.data, wb_fp1_int.data);
      @(negedge clk);
      exec_alubr.valid = 1'b0;
      wb_fp1_int.valid = 1'b0;
      checks++;
      if (!done_alubr.valid || !csr_access.write_valid) fail("sfence not completed with its value");
      expect_equal("sfence value", csr_access.write_data, value);
      expect_equal("sfence rob", xlen_t'(csr_access.write_rob), xlen_t'(u.rob));
    end
  endtask

  // a mispredicted branch kills a divide in flight and a multiply in its pipe
  task automatic test_kill();
    uop_t d;
    uop_t m;
    uop_t br;
    d = make_uop(FU_DIV, op_t'(MD_DIVU), 1'b0, '0, 8'd9, 70);
    d.brmask[3] = 1'b1;
    br = make_uop(FU_BRANCH, op_t'(ALU_ADD), 1'b0, '0, '0, 69);
    br.f.br_cond = BR_EQ;
    br.brtag_valid = 1'b1;
    br.brtag = 4'd3;
    br.pred.taken = 1'b0;
    @(negedge clk);
    exec_muldiv.valid = 1'b1;
    exec_muldiv.uop   = d;
    exec_muldiv.src1  = '1;
    exec_muldiv.src2  = 64'd3;
    @(negedge clk);
    m = make_uop(FU_MUL, op_t'(MD_MUL), 1'b0, '0, 8'd10, 71);
    m.brmask[3] = 1'b1;
    exec_muldiv.uop = m;
    exec_alubr.valid = 1'b1;
    exec_alubr.uop = br;
    exec_alubr.src1 = 64'd5;
    exec_alubr.src2 = 64'd5;
    @(negedge clk);
    exec_muldiv.valid = 1'b0;
    exec_alubr.valid  = 1'b0;
    checks++;
    if (!branch.valid || !branch.mispredict) fail("branch did not mispredict");
    for (int n = 0; n < 40; n++) begin
      @(negedge clk);
      checks++;
      if (wb_shared.valid || done_muldiv.valid) fail("killed multiply or divide wrote back");
    end
    checks++;
    if (exec_muldiv.busy) fail("divider still busy after its kill");
  endtask

  // a flush drops what is in EX and WB
  task automatic test_flush();
    @(negedge clk);
    exec_alu0.valid = 1'b1;
    exec_alu0.uop   = make_uop(FU_ALU, op_t'(ALU_ADD), 1'b0, '0, 8'd5, 1);
    @(negedge clk);
    flush.valid = 1'b1;
    exec_alu0.valid = 1'b1;
    #1;
    checks++;
    if (wb_alu0.valid || done_alu0.valid) fail("write survived a flush");
    @(negedge clk);
    flush.valid = 1'b0;
    exec_alu0.valid = 1'b0;
    checks++;
    if (wb_alu0.valid || done_alu0.valid) fail("micro-op in EX survived a flush");
  endtask

  initial begin
    int seed;
    errors = 0;
    checks = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    test_alu(4000);
    test_mul(1500);
    test_div(150);
    test_div_vectors();
    test_csr();
    test_sfence_and_fp1();
    test_kill();
    test_flush();
    repeat (5) @(negedge clk);
    $display("tb_intex: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS tb_intex");
    else $fatal(1, "FAIL tb_intex");
    $finish;
  end

endmodule
