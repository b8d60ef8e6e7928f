module dgf_intex
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dgf_exec_if.pipe exec_alu0,
    dgf_exec_if.pipe exec_alu1,
    dgf_exec_if.pipe exec_alubr,
    dgf_exec_if.pipe exec_muldiv,

    dgf_wb_if.source wb_alu0,
    dgf_wb_if.source wb_alu1,
    dgf_wb_if.source wb_alubr,
    dgf_wb_if.source wb_shared,
    dgf_wb_if.sink   wb_fp1_int,
    dgf_wb_if.sink   wb_ld,

    dgf_complete_if.source done_alu0,
    dgf_complete_if.source done_alu1,
    dgf_complete_if.source done_alubr,
    dgf_complete_if.source done_muldiv,

    dgf_branch_if.source   branch,
    dgf_csr_access_if.pipe csr_access,
    dgf_wakeup_if.intdiv   wakeup,
    dgf_flush_if.sink      flush
);

  localparam int AluPipes = 3;
  localparam int Alu0 = 0;
  localparam int Alu1 = 1;
  localparam int AluBr = 2;

  // every pipe kills on the branch it broadcasts from its own WB register
  logic   kill_valid;
  brtag_t kill_tag;
  logic   clear_valid;

  assign kill_valid  = branch.valid && branch.mispredict;
  assign kill_tag    = branch.tag;
  assign clear_valid = branch.valid;

  brmask_t kill_mask;
  assign kill_mask = kill_valid ? brmask_t'(1) << kill_tag : '0;

  function automatic logic dies(brmask_t mask, brmask_t kill, logic flush_now);
    return flush_now || |(mask & kill);
  endfunction

  // bypass: results on the write ports this cycle
  xlen_t [NUM_INT_WB-1:0] bypass;
  assign bypass[IWB_ALU0]   = wb_alu0.data;
  assign bypass[IWB_ALU1]   = wb_alu1.data;
  assign bypass[IWB_ALUBR]  = wb_alubr.data;
  assign bypass[IWB_LD]     = wb_ld.data;
  assign bypass[IWB_SHARED] = wb_shared.data;

  // a flat and-or of one-hot selects, so the port decode does not sit in front of a mux tree
  function automatic xlen_t operand(logic take_bypass, logic [2:0] port, xlen_t value,
                                    xlen_t [NUM_INT_WB-1:0] results);
    xlen_t picked;
    picked = take_bypass ? '0 : value;
    for (int w = 0; w < NUM_INT_WB; w++) begin
      picked |= (take_bypass && port == 3'(w)) ? results[w] : '0;
    end
    return picked;
  endfunction

  function automatic xlen_t immediate(logic [31:0] imm);
    return {{32{imm[31]}}, imm};
  endfunction

  // alu operands and results
  logic  [AluPipes-1:0] ex_valid;
  uop_t  [AluPipes-1:0] ex_uop;
  xlen_t [AluPipes-1:0] ex_a;
  xlen_t [AluPipes-1:0] ex_b;
  xlen_t [AluPipes-1:0] ex_rs2;
  // The shifters take their amount from a copy of the operand select, kept apart so that
  // their fan-out does not load the adder's operand bits.
  (* keep *) logic [AluPipes-1:0][5:0] ex_amount;
  xlen_t [AluPipes-1:0] ex_result;

  always_comb begin
    ex_valid[Alu0] = exec_alu0.valid && !dies(exec_alu0.uop.brmask, kill_mask, flush.valid);
    ex_uop[Alu0] = exec_alu0.uop;
    ex_a[Alu0] = operand(exec_alu0.src1_bypass, exec_alu0.src1_port, exec_alu0.src1, bypass);
    ex_rs2[Alu0] = operand(exec_alu0.src2_bypass, exec_alu0.src2_port, exec_alu0.src2, bypass);
    ex_valid[Alu1] = exec_alu1.valid && !dies(exec_alu1.uop.brmask, kill_mask, flush.valid);
    ex_uop[Alu1] = exec_alu1.uop;
    ex_a[Alu1] = operand(exec_alu1.src1_bypass, exec_alu1.src1_port, exec_alu1.src1, bypass);
    ex_rs2[Alu1] = operand(exec_alu1.src2_bypass, exec_alu1.src2_port, exec_alu1.src2, bypass);
    ex_valid[AluBr] = exec_alubr.valid && !dies(exec_alubr.uop.brmask, kill_mask, flush.valid);
    ex_uop[AluBr] = exec_alubr.uop;
    ex_a[AluBr] = operand(exec_alubr.src1_bypass, exec_alubr.src1_port, exec_alubr.src1, bypass);
    ex_rs2[AluBr] = operand(exec_alubr.src2_bypass, exec_alubr.src2_port, exec_alubr.src2, bypass);
    for (int p = 0; p < AluPipes; p++) begin
      ex_b[p] = ex_uop[p].psrc2_valid ? ex_rs2[p] : immediate(ex_uop[p].f.imm);
    end
    ex_amount[Alu0] = exec_alu0.uop.psrc2_valid ? 6'(operand(
        exec_alu0.src2_bypass, exec_alu0.src2_port, exec_alu0.src2, bypass)) :
        exec_alu0.uop.f.imm[5:0];
    ex_amount[Alu1] = exec_alu1.uop.psrc2_valid ? 6'(operand(
        exec_alu1.src2_bypass, exec_alu1.src2_port, exec_alu1.src2, bypass)) :
        exec_alu1.uop.f.imm[5:0];
    ex_amount[AluBr] = exec_alubr.uop.psrc2_valid ? 6'(operand(
        exec_alubr.src2_bypass, exec_alubr.src2_port, exec_alubr.src2, bypass)) :
        exec_alubr.uop.f.imm[5:0];
  end

  for (genvar p = 0; p < AluPipes; p++) begin : g_alu
    dgf_intex_alu u_alu (
        .op    (alu_op_e'(ex_uop[p].f.op)),
        .a     (ex_a[p]),
        .b     (ex_b[p]),
        .amount(ex_amount[p]),
        .pc    (vaddr_sext(ex_uop[p].pc)),
        .result(ex_result[p])
    );
  end

  // branch resolution
  logic   br_taken;
  vaddr_t br_target;
  xlen_t  br_target_full;
  xlen_t  br_link;
  vaddr_t br_redirect;
  logic   br_mispredict;

  dgf_intex_branch u_branch (
      .uop        (ex_uop[AluBr]),
      .a          (ex_a[AluBr]),
      .b          (ex_b[AluBr]),
      .taken      (br_taken),
      .target     (br_target),
      .target_full(br_target_full),
      .link       (br_link),
      .redirect_pc(br_redirect),
      .mispredict (br_mispredict)
  );

  // csr access: the read is asked in EX and answered the next cycle, when
  // the pipe holds no other micro-op because issue leaves that slot empty
  logic  csr_start;
  logic  csr_valid_q;
  uop_t  csr_uop_q;
  xlen_t csr_operand_q;
  logic  csr_intent;
  logic  csr_intent_q;
  xlen_t csr_new;

  assign csr_start = ex_valid[AluBr] && ex_uop[AluBr].f.fu == FU_CSR;

  always_comb begin
    csr_op_e op;
    op = csr_op_e'(ex_uop[AluBr].f.op[1:0]);
    // decide from the rs1 field, never psrc1, because rename maps a zero idiom to the zero register
    if (op == CSR_RW) csr_intent = 1'b1;
    else csr_intent = ex_uop[AluBr].f.imm[4:0] != '0;
  end

  assign csr_access.read_valid = csr_start;
  assign csr_access.read_addr = ex_uop[AluBr].f.csr_addr;
  assign csr_access.read_write_intent = csr_intent;

  always_comb begin
    case (csr_op_e'(csr_uop_q.f.op[1:0]))
      CSR_RS:  csr_new = csr_access.read_data | csr_operand_q;
      CSR_RC:  csr_new = csr_access.read_data & ~csr_operand_q;
      default: csr_new = csr_operand_q;
    endcase
    // the seip line shows in rd but never in the value written back to mip
    if (csr_access.read_seip_external && !csr_operand_q[IRQ_S_EXT]) csr_new[IRQ_S_EXT] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) csr_valid_q <= 1'b0;
    else csr_valid_q <= csr_start;
    csr_uop_q <= ex_uop[AluBr];
    csr_intent_q <= csr_intent;
    csr_operand_q <= ex_uop[AluBr].f.imm[5] ? {59'd0, ex_uop[AluBr].f.imm[4:0]} : ex_a[AluBr];
  end

  // multiply and divide
  logic  md_valid;
  uop_t  md_uop;
  xlen_t md_a;
  xlen_t md_b;

  assign md_valid = exec_muldiv.valid && !dies(exec_muldiv.uop.brmask, kill_mask, flush.valid);
  assign md_uop = exec_muldiv.uop;
  assign md_a = operand(exec_muldiv.src1_bypass, exec_muldiv.src1_port, exec_muldiv.src1, bypass);
  assign md_b = operand(exec_muldiv.src2_bypass, exec_muldiv.src2_port, exec_muldiv.src2, bypass);

  // the write stages read a few fields of the micro-op
  /* verilator lint_off UNUSEDSIGNAL */
  logic  mul_valid;
  uop_t  mul_uop;
  xlen_t mul_result;

  dgf_intex_mul u_mul (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (md_valid && md_uop.f.fu == FU_MUL),
      .uop         (md_uop),
      .a           (md_a),
      .b           (md_b),
      .kill_valid  (kill_valid),
      .kill_tag    (kill_tag),
      .clear_valid (clear_valid),
      .clear_tag_in(kill_tag),
      .flush       (flush.valid),
      .result_valid(mul_valid),
      .result_uop  (mul_uop),
      .result      (mul_result)
  );

  logic  div_write;
  uop_t  div_uop;
  xlen_t div_result;
  /* verilator lint_on UNUSEDSIGNAL */

  dgf_intex_div u_div (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (md_valid && md_uop.f.fu == FU_DIV),
      .uop         (md_uop),
      .a           (md_a),
      .b           (md_b),
      .kill_valid  (kill_valid),
      .kill_tag    (kill_tag),
      .clear_valid (clear_valid),
      .clear_tag_in(kill_tag),
      .flush       (flush.valid),
      .busy        (exec_muldiv.busy),
      .request     (wakeup.int_div_request),
      .request_pdst(wakeup.int_div_pdst),
      .grant       (wakeup.int_div_grant),
      .write_valid (div_write),
      .write_uop   (div_uop),
      .write_data  (div_result)
  );

  assign exec_alu0.busy  = 1'b0;
  assign exec_alu1.busy  = 1'b0;
  assign exec_alubr.busy = 1'b0;

  // WB registers
  logic   [AluPipes-1:0] wb_valid_q;
  preg_t  [AluPipes-1:0] wb_pdst_q;
  xlen_t  [AluPipes-1:0] wb_data_q;
  logic   [AluPipes-1:0] done_valid_q;
  uop_t   [AluPipes-1:0] done_uop_q;
  exc_t                  done_exc_q;
  logic                  done_taken_q;
  logic                  branch_valid_q;
  logic                  branch_mispredict_q;
  vaddr_t                branch_redirect_q;
  vaddr_t                branch_target_q;
  xlen_t                 branch_full_q;
  logic                  csr_write_q;
  xlen_t                 csr_write_data_q;

  logic   [AluPipes-1:0] wb_valid_d;
  xlen_t  [AluPipes-1:0] wb_data_d;
  logic   [AluPipes-1:0] done_valid_d;
  uop_t   [AluPipes-1:0] done_uop_d;

  always_comb begin
    for (int p = 0; p < AluPipes; p++) begin
      wb_valid_d[p] = ex_valid[p] && ex_uop[p].pdst_valid && !ex_uop[p].pdst_fp;
      wb_data_d[p] = ex_result[p];
      done_valid_d[p] = ex_valid[p];
      done_uop_d[p] = ex_uop[p];
      done_uop_d[p].brmask = clear_tag(ex_uop[p].brmask, clear_valid, kill_tag);
    end
    if (ex_uop[AluBr].f.fu == FU_BRANCH && ex_uop[AluBr].f.fuse != FUSE_CMP_BRANCH) begin
      wb_data_d[AluBr] = br_link;
    end

    // the csr's second cycle owns the alu-br WB
    if (csr_start) begin
      wb_valid_d[AluBr]   = 1'b0;
      done_valid_d[AluBr] = 1'b0;
    end
    // the data is picked by the register alone, so a kill gates only the valids
    if (csr_valid_q) wb_data_d[AluBr] = csr_access.read_data;
    if (csr_valid_q && !dies(csr_uop_q.brmask, kill_mask, flush.valid)) begin
      wb_valid_d[AluBr] = csr_uop_q.pdst_valid && !csr_uop_q.pdst_fp;
      done_valid_d[AluBr] = 1'b1;
      done_uop_d[AluBr] = csr_uop_q;
      done_uop_d[AluBr].brmask = clear_tag(csr_uop_q.brmask, clear_valid, kill_tag);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_q     <= '0;
      done_valid_q   <= '0;
      branch_valid_q <= 1'b0;
      csr_write_q    <= 1'b0;
    end else begin
      wb_valid_q <= wb_valid_d;
      done_valid_q <= done_valid_d;
      branch_valid_q <= ex_valid[AluBr] && !csr_start && ex_uop[AluBr].f.fu == FU_BRANCH &&
          ex_uop[AluBr].brtag_valid;
      csr_write_q <= (csr_valid_q && !dies(
          csr_uop_q.brmask, kill_mask, flush.valid
      ) && csr_intent_q && !csr_access.read_illegal) ||
          (ex_valid[AluBr] && ex_uop[AluBr].f.fu == FU_SYSTEM);
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < AluPipes; p++) begin
      wb_pdst_q[p] <= done_uop_d[p].pdst;
    end
    wb_data_q <= wb_data_d;
    done_uop_q <= done_uop_d;
    done_exc_q <= '{valid: csr_valid_q && csr_access.read_illegal, cause: EXC_ILLEGAL};
    done_taken_q <= ex_valid[AluBr] && !csr_start && ex_uop[AluBr].f.fu == FU_BRANCH && br_taken;
    branch_mispredict_q <= br_mispredict;
    branch_redirect_q <= br_redirect;
    branch_target_q <= br_target;
    branch_full_q <= br_target_full;
    csr_write_data_q <= csr_valid_q ? csr_new : ex_a[AluBr];
  end

  // outputs, dropped when a branch or flush in this same cycle kills them
  logic [AluPipes-1:0] alive;
  always_comb begin
    for (int p = 0; p < AluPipes; p++)
    alive[p] = !dies(done_uop_q[p].brmask, kill_mask, flush.valid);
  end

  assign wb_alu0.valid  = wb_valid_q[Alu0] && alive[Alu0];
  assign wb_alu0.pdst   = wb_pdst_q[Alu0];
  assign wb_alu0.data   = wb_data_q[Alu0];
  assign wb_alu1.valid  = wb_valid_q[Alu1] && alive[Alu1];
  assign wb_alu1.pdst   = wb_pdst_q[Alu1];
  assign wb_alu1.data   = wb_data_q[Alu1];
  assign wb_alubr.valid = wb_valid_q[AluBr] && alive[AluBr];
  assign wb_alubr.pdst  = wb_pdst_q[AluBr];
  assign wb_alubr.data  = wb_data_q[AluBr];

  `define DGF_INTEX_DONE(IF, P) \
    assign IF.valid = done_valid_q[P] && alive[P]; \
    assign IF.rob = done_uop_q[P].rob; \
    assign IF.part = done_uop_q[P].part; \
    assign IF.fflags = '0; \
    assign IF.replay = 1'b0;

  `DGF_INTEX_DONE(done_alu0, Alu0)
  `DGF_INTEX_DONE(done_alu1, Alu1)
  `DGF_INTEX_DONE(done_alubr, AluBr)
  `undef DGF_INTEX_DONE

  // a taken jump reports its full target, kept at the rob for a fetch fault there
  assign done_alu0.tval         = '0;
  assign done_alu1.tval         = '0;
  assign done_alubr.tval        = branch_full_q;
  assign done_alu0.exc          = '{valid: 1'b0, cause: EXC_ILLEGAL};
  assign done_alu0.taken        = 1'b0;
  assign done_alu1.exc          = '{valid: 1'b0, cause: EXC_ILLEGAL};
  assign done_alu1.taken        = 1'b0;
  assign done_alubr.exc         = done_exc_q;
  assign done_alubr.taken       = done_taken_q;

  // a branch that a flush in its own WB cycle squashes is not broadcast
  assign branch.valid           = branch_valid_q && !flush.valid;
  assign branch.tag             = done_uop_q[AluBr].brtag;
  assign branch.mispredict      = branch_mispredict_q;
  assign branch.redirect_pc     = branch_redirect_q;
  assign branch.rob             = done_uop_q[AluBr].rob;
  assign branch.lq              = done_uop_q[AluBr].lq;
  assign branch.sq              = done_uop_q[AluBr].sq;
  assign branch.record_valid    = branch_valid_q && done_uop_q[AluBr].pred.brq_valid;
  assign branch.record          = done_uop_q[AluBr].pred.brq;
  assign branch.taken           = done_taken_q;
  assign branch.target          = branch_target_q;

  assign csr_access.write_valid = csr_write_q && alive[AluBr];
  assign csr_access.write_rob   = done_uop_q[AluBr].rob;
  assign csr_access.write_data  = csr_write_data_q;

  // shared write port: multiplier, divider, and fp1's integer results, whose
  // slots issue keeps apart
  logic  shared_valid;
  preg_t shared_pdst;
  xlen_t shared_data;
  logic  mul_alive;
  logic  div_alive;

  assign mul_alive = mul_valid && !dies(mul_uop.brmask, kill_mask, flush.valid);
  assign div_alive = div_write && !dies(div_uop.brmask, kill_mask, flush.valid);

  // The multiplier and divider give zero data outside their write cycles, so the data is an
  // or of the writers, and a kill gates only the valid.
  always_comb begin
    shared_valid = wb_fp1_int.valid;
    shared_pdst  = wb_fp1_int.pdst;
    shared_data  = mul_result | div_result | (wb_fp1_int.valid ? wb_fp1_int.data : '0);
    if (mul_valid) begin
      shared_valid = mul_alive && mul_uop.pdst_valid && !mul_uop.pdst_fp;
      shared_pdst  = mul_uop.pdst;
    end
    if (div_write) begin
      shared_valid = div_alive && div_uop.pdst_valid && !div_uop.pdst_fp;
      shared_pdst  = div_uop.pdst;
    end
  end

  assign wb_shared.valid = shared_valid;
  assign wb_shared.pdst  = shared_pdst;
  assign wb_shared.data  = shared_data;

  assign done_muldiv.valid  = mul_alive || div_alive;
  assign done_muldiv.rob    = div_alive ? div_uop.rob : mul_uop.rob;
  assign done_muldiv.part   = div_alive ? div_uop.part : mul_uop.part;
  assign done_muldiv.exc    = '{valid: 1'b0, cause: EXC_ILLEGAL};
  assign done_muldiv.tval   = '0;
  assign done_muldiv.fflags = '0;
  assign done_muldiv.replay = 1'b0;
  assign done_muldiv.taken  = 1'b0;

endmodule
