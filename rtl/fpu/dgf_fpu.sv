module dgf_fpu
  import dgf_pkg::*;
  import dgf_fpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dgf_exec_if.pipe exec_fp0,
    dgf_exec_if.pipe exec_fp1,
    dgf_exec_if.pipe exec_i2f,

    dgf_wb_if.source wb_fp0,
    dgf_wb_if.source wb_fp1,
    dgf_wb_if.source wb_fp1_int,
    dgf_wb_if.sink   wb_ld_fp,

    // integer write ports, for bypassed operands of integer-to-fp micro-ops
    dgf_wb_if.sink wb_alu0,
    dgf_wb_if.sink wb_alu1,
    dgf_wb_if.sink wb_alubr,
    dgf_wb_if.sink wb_ld,
    dgf_wb_if.sink wb_shared,

    dgf_complete_if.source done_fp0,
    dgf_complete_if.source done_fp1,

    dgf_wakeup_if.fpdiv wakeup,
    dgf_csr_if.sink     csr,
    dgf_branch_if.sink  branch,
    dgf_flush_if.sink   flush
);

  localparam int QueueDepth = 4;
  localparam int QueueIndexW = 3;

  fpu_kill_t kill;

  assign kill = '{
          flush: flush.valid,
          branch: branch.valid,
          mispredict: branch.mispredict,
          tag: branch.tag
      };

  function automatic logic [2:0] resolved_rm(logic [2:0] rm, logic [2:0] frm);
    return (rm == RM_DYN) ? frm : rm;
  endfunction

  // bypass sources
  xlen_t [ NUM_FP_WB-1:0] fp_port;
  xlen_t [NUM_INT_WB-1:0] int_port;

  always_comb begin
    fp_port[FWB_FP0]     = wb_fp0.data;
    fp_port[FWB_FP1]     = wb_fp1.data;
    fp_port[FWB_LD]      = wb_ld_fp.data;
    int_port[IWB_ALU0]   = wb_alu0.data;
    int_port[IWB_ALU1]   = wb_alu1.data;
    int_port[IWB_ALUBR]  = wb_alubr.data;
    int_port[IWB_LD]     = wb_ld.data;
    int_port[IWB_SHARED] = wb_shared.data;
  end

  // a flat and-or of one-hot selects, so the port decode does not sit in front of a mux tree
  function automatic xlen_t fp_operand(xlen_t value, logic bypass, logic [2:0] port,
                                       xlen_t [NUM_FP_WB-1:0] ports);
    xlen_t picked;
    picked = bypass ? '0 : value;
    for (int w = 0; w < NUM_FP_WB; w++) begin
      picked |= (bypass && port == 3'(w)) ? ports[w] : '0;
    end
    return picked;
  endfunction

  xlen_t fp0_a;
  xlen_t fp0_b;
  xlen_t fp0_c;
  xlen_t fp1_a;
  xlen_t fp1_b;
  xlen_t i2f_x;

  assign fp0_a = fp_operand(exec_fp0.src1, exec_fp0.src1_bypass, exec_fp0.src1_port, fp_port);
  assign fp0_b = fp_operand(exec_fp0.src2, exec_fp0.src2_bypass, exec_fp0.src2_port, fp_port);
  assign fp0_c = fp_operand(exec_fp0.src3, exec_fp0.src3_bypass, exec_fp0.src3_port, fp_port);
  assign fp1_a = fp_operand(exec_fp1.src1, exec_fp1.src1_bypass, exec_fp1.src1_port, fp_port);
  assign fp1_b = fp_operand(exec_fp1.src2, exec_fp1.src2_bypass, exec_fp1.src2_port, fp_port);

  always_comb begin
    i2f_x = exec_i2f.src1_bypass ? '0 : exec_i2f.src1;
    for (int w = 0; w < NUM_INT_WB; w++) begin
      i2f_x |= (exec_i2f.src1_bypass && exec_i2f.src1_port == 3'(w)) ? int_port[w] : '0;
    end
  end

  fpu_tag_t fp0_tag;
  fpu_tag_t fp1_tag_in;
  fpu_tag_t i2f_tag;

  assign fp0_tag = '{
          rob: exec_fp0.uop.rob,
          pdst: exec_fp0.uop.pdst,
          brmask: exec_fp0.uop.brmask
      };
  assign fp1_tag_in = '{
          rob: exec_fp1.uop.rob,
          pdst: exec_fp1.uop.pdst,
          brmask: exec_fp1.uop.brmask
      };
  assign i2f_tag = '{
          rob: exec_i2f.uop.rob,
          pdst: exec_i2f.uop.pdst,
          brmask: exec_i2f.uop.brmask
      };

  // fp0: fma family and multiply
  logic fma_valid;
  fpu_tag_t fma_tag;
  xlen_t fma_data;
  logic [4:0] fma_flags;

  dgf_fpu_fma u_fma (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (exec_fp0.valid),
      .in_tag           (fp0_tag),
      .in_op            (fp_op_e'(exec_fp0.uop.f.op[4:0])),
      .in_fmt           (exec_fp0.uop.f.fp_fmt),
      .in_rm            (resolved_rm(exec_fp0.uop.f.rm, csr.frm)),
      .in_a             (fp0_a),
      .in_b             (fp0_b),
      .in_c             (fp0_c),
      .flush_valid      (flush.valid),
      .branch_valid     (branch.valid),
      .branch_mispredict(branch.mispredict),
      .branch_tag       (branch.tag),
      .out_valid        (fma_valid),
      .out_tag          (fma_tag),
      .out_data         (fma_data),
      .out_flags        (fma_flags)
  );

  // fp1 and the integer-to-fp converter
  logic fp1_valid;
  fpu_tag_t fp1_tag;
  xlen_t fp1_data;
  logic [4:0] fp1_flags;
  logic int_valid;
  fpu_tag_t int_tag;
  xlen_t int_data;
  logic [4:0] int_flags;
  logic div_busy;
  logic div_request;
  preg_t div_request_pdst;

  dgf_fpu_fp1 u_fp1 (
      .clk              (clk),
      .rst_n            (rst_n),
      .ex_valid         (exec_fp1.valid),
      .ex_tag           (fp1_tag_in),
      .ex_fu            (exec_fp1.uop.f.fu),
      .ex_op            (fp_op_e'(exec_fp1.uop.f.op[4:0])),
      .ex_fmt           (exec_fp1.uop.f.fp_fmt),
      .ex_rm            (resolved_rm(exec_fp1.uop.f.rm, csr.frm)),
      .ex_imm           (exec_fp1.uop.f.imm[2:0]),
      .ex_a             (fp1_a),
      .ex_b             (fp1_b),
      .i2f_valid        (exec_i2f.valid),
      .i2f_tag          (i2f_tag),
      .i2f_op           (fp_op_e'(exec_i2f.uop.f.op[4:0])),
      .i2f_fmt          (exec_i2f.uop.f.fp_fmt),
      .i2f_rm           (resolved_rm(exec_i2f.uop.f.rm, csr.frm)),
      .i2f_type         (cvt_int_e'(exec_i2f.uop.f.imm[1:0])),
      .i2f_x            (i2f_x),
      .flush_valid      (flush.valid),
      .branch_valid     (branch.valid),
      .branch_mispredict(branch.mispredict),
      .branch_tag       (branch.tag),
      .div_busy         (div_busy),
      .div_request      (div_request),
      .div_request_pdst (div_request_pdst),
      .div_grant        (wakeup.fp_div_grant),
      .fp_valid         (fp1_valid),
      .fp_tag           (fp1_tag),
      .fp_data          (fp1_data),
      .fp_flags         (fp1_flags),
      .int_valid        (int_valid),
      .int_tag          (int_tag),
      .int_data         (int_data),
      .int_flags        (int_flags)
  );

  assign exec_fp0.busy = 1'b0;
  assign exec_fp1.busy = div_busy;
  assign exec_i2f.busy = 1'b0;

  assign wakeup.fp_div_request = div_request;
  assign wakeup.fp_div_pdst = div_request_pdst;
  assign wakeup.fp_div_to_int = 1'b0;

  // write ports; a result killed in its own write cycle is dropped
  logic fma_live;
  logic fp1_live;
  logic int_live;

  assign fma_live = fma_valid && !tag_killed(fma_tag, kill);
  assign fp1_live = fp1_valid && !tag_killed(fp1_tag, kill);
  assign int_live = int_valid && !tag_killed(int_tag, kill);

  assign wb_fp0.valid = fma_live;
  assign wb_fp0.pdst = fma_tag.pdst;
  assign wb_fp0.data = fma_data;
  assign wb_fp1.valid = fp1_live;
  assign wb_fp1.pdst = fp1_tag.pdst;
  assign wb_fp1.data = fp1_data;
  assign wb_fp1_int.valid = int_live;
  assign wb_fp1_int.pdst = int_tag.pdst;
  assign wb_fp1_int.data = int_data;

  // integer results can complete in the same cycle as an fp1 write, so
  // their completions wait in a queue for a cycle in which either done
  // port is idle
  typedef struct packed {
    logic       alive;
    fpu_tag_t   tag;
    logic [4:0] flags;
  } pending_t;

  logic [QueueDepth-1:0] pending_valid_q;
  pending_t [QueueDepth-1:0] pending_q;
  logic port0_free;
  logic port1_free;
  logic [1:0] pops;
  logic [QueueIndexW-1:0] pending_count;

  assign port0_free = !fma_live;
  assign port1_free = !fp1_live;

  always_comb begin
    pending_count = '0;
    for (int i = 0; i < QueueDepth; i++) begin
      pending_count = pending_count + QueueIndexW'(pending_valid_q[i]);
    end
  end

  // the queue is kept packed at its head
  always_comb begin
    if (port0_free && port1_free) pops = (pending_count >= 2) ? 2'd2 : 2'(pending_count);
    else if (port0_free || port1_free) pops = (pending_count != 0) ? 2'd1 : 2'd0;
    else pops = 2'd0;
  end

  always_comb begin
    done_fp0.valid  = fma_live;
    done_fp0.rob    = fma_tag.rob;
    done_fp0.fflags = fma_flags;
    done_fp1.valid  = fp1_live;
    done_fp1.rob    = fp1_tag.rob;
    done_fp1.fflags = fp1_flags;
    if (port1_free && pending_valid_q[0]) begin
      done_fp1.valid  = pending_q[0].alive && !tag_killed(pending_q[0].tag, kill);
      done_fp1.rob    = pending_q[0].tag.rob;
      done_fp1.fflags = pending_q[0].flags;
      if (port0_free && pending_valid_q[1]) begin
        done_fp0.valid  = pending_q[1].alive && !tag_killed(pending_q[1].tag, kill);
        done_fp0.rob    = pending_q[1].tag.rob;
        done_fp0.fflags = pending_q[1].flags;
      end
    end else if (port0_free && pending_valid_q[0]) begin
      done_fp0.valid  = pending_q[0].alive && !tag_killed(pending_q[0].tag, kill);
      done_fp0.rob    = pending_q[0].tag.rob;
      done_fp0.fflags = pending_q[0].flags;
    end
  end

  assign done_fp0.part   = UOP_MAIN;
  assign done_fp0.exc    = '0;
  assign done_fp0.tval   = '0;
  assign done_fp0.replay = 1'b0;
  assign done_fp0.taken  = 1'b0;
  assign done_fp1.part   = UOP_MAIN;
  assign done_fp1.exc    = '0;
  assign done_fp1.tval   = '0;
  assign done_fp1.replay = 1'b0;
  assign done_fp1.taken  = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush.valid) begin
      pending_valid_q <= '0;
    end else begin
      logic [QueueDepth:0] valid_next;
      pending_t [QueueDepth:0] next;
      valid_next = {1'b0, pending_valid_q};
      next = {pending_t'('0), pending_q};
      for (int i = 0; i <= QueueDepth; i++) begin
        if (tag_killed(next[i].tag, kill)) next[i].alive = 1'b0;
        next[i].tag = tag_cleared(next[i].tag, kill);
      end
      valid_next = valid_next >> pops;
      next = next >> (pops * $bits(pending_t));
      valid_next[pending_count-QueueIndexW'(pops)] = int_live;
      next[pending_count-QueueIndexW'(pops)] = '{
          alive: 1'b1,
          tag: tag_cleared(int_tag, kill),
          flags: int_flags
      };
      pending_valid_q <= valid_next[QueueDepth-1:0];
      pending_q <= next[QueueDepth-1:0];
    end
  end

endmodule
