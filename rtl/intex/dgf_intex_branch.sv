// the resolution reads the control-flow fields of the micro-op
/* verilator lint_off UNUSEDSIGNAL */
module dgf_intex_branch
  import dgf_pkg::*;
(
    input  uop_t   uop,
    input  xlen_t  a,
    input  xlen_t  b,
    output logic   taken,
    output vaddr_t target,
    output xlen_t  target_full,
    output xlen_t  link,
    output vaddr_t redirect_pc,
    output logic   mispredict
);
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic vaddr_t to_vaddr(xlen_t value);
    vaddr_t v;
    v.addr = value[VADDR_W-1:0];
    v.invalid = !(&value[XLEN-1:VADDR_W-1]) && (|value[XLEN-1:VADDR_W-1]);
    return v;
  endfunction

  localparam int Targets = 3;
  localparam int TargetAuipc = 0;
  localparam int TargetJalr = 1;
  localparam int TargetOffset = 2;

  xlen_t pc;
  xlen_t fallthrough;
  xlen_t length;
  xlen_t immediate;
  xlen_t [Targets-1:0] candidate;
  vaddr_t [Targets-1:0] candidate_vaddr;
  logic [Targets-1:0] candidate_wrong;
  logic [Targets-1:0] pick;
  logic less;

  // the sums use prefix adders, because a plain sum maps to a ripple chain
  xlen_t [Targets-1:0] addend_a;
  xlen_t [Targets-1:0] addend_b;
  xlen_t [Targets-1:0] sum;

  always_comb begin
    pc = vaddr_sext(uop.pc);
    length = uop.f.rvc ? 64'd2 : 64'd4;
    if (uop.f.fuse != FUSE_NONE) length = length + (uop.f.rvc2 ? 64'd2 : 64'd4);
    immediate = {{32{uop.f.imm[31]}}, uop.f.imm};
    addend_a[TargetAuipc] = pc;
    addend_b[TargetAuipc] = immediate;
    addend_a[TargetJalr] = a;
    addend_b[TargetJalr] = immediate;
    addend_a[TargetOffset] = pc;
    addend_b[TargetOffset] = {{43{uop.f.br_offset[20]}}, uop.f.br_offset};
  end

  // the carry outs are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar t = 0; t < Targets; t++) begin : g_target
    dgf_intex_prefix_adder #(
        .WIDTH(XLEN)
    ) u_target (
        .a        (addend_a[t]),
        .b        (addend_b[t]),
        .carry_in (1'b0),
        .sum      (sum[t]),
        .carry_out()
    );
  end

  dgf_intex_prefix_adder #(
      .WIDTH(XLEN)
  ) u_fallthrough (
      .a        (pc),
      .b        (length),
      .carry_in (1'b0),
      .sum      (fallthrough),
      .carry_out()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // every target is compared with the prediction at once, and the branch kind only picks
  // among the results
  always_comb begin
    link = fallthrough;
    candidate[TargetAuipc] = sum[TargetAuipc] & ~64'd1;
    candidate[TargetJalr] = sum[TargetJalr] & ~64'd1;
    candidate[TargetOffset] = sum[TargetOffset];
    for (int t = 0; t < Targets; t++) begin
      candidate_vaddr[t] = to_vaddr(candidate[t]);
      candidate_wrong[t] = uop.pred.target != candidate_vaddr[t];
    end

    pick = '0;
    if (uop.f.fuse == FUSE_AUIPC_JALR) pick[TargetAuipc] = 1'b1;
    else if (uop.f.br_cond == BR_JALR) pick[TargetJalr] = 1'b1;
    else pick[TargetOffset] = 1'b1;

    target_full = '0;
    target = '0;
    for (int t = 0; t < Targets; t++) begin
      target_full |= pick[t] ? candidate[t] : '0;
      target |= pick[t] ? candidate_vaddr[t] : '0;
    end
  end

  logic less_signed;
  logic less_unsigned;

  dgf_intex_compare u_compare (
      .a            (a),
      .b            (b),
      .less_signed  (less_signed),
      .less_unsigned(less_unsigned)
  );

  // a fused compare writes only 0 or 1, so its branch tests the compare directly
  always_comb begin
    less = (alu_op_e'(uop.f.op) == ALU_SLTU) ? less_unsigned : less_signed;
    case (uop.f.br_cond)
      BR_EQ: taken = a == b;
      BR_NE: taken = a != b;
      BR_LT: taken = less_signed;
      BR_GE: taken = !less_signed;
      BR_LTU: taken = less_unsigned;
      BR_GEU: taken = !less_unsigned;
      BR_CMP_EQZ: taken = !less;
      BR_CMP_NEZ: taken = less;
      default: taken = 1'b1;
    endcase
    if (uop.f.fuse == FUSE_AUIPC_JALR) taken = 1'b1;

    redirect_pc = taken ? target : to_vaddr(fallthrough);

    if (pick[TargetJalr]) begin
      mispredict = !uop.pred.taken || |(pick & candidate_wrong);
    end else begin
      mispredict = taken != uop.pred.taken || (taken && |(pick & candidate_wrong));
    end
  end

endmodule
