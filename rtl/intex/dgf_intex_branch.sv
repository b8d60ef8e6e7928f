// the resolution reads the control-flow fields of the micro-op
/* verilator lint_off UNUSEDSIGNAL */
module dgf_intex_branch
  import dgf_pkg::*;
(
    input  uop_t   uop,
    input  xlen_t  a,
    input  xlen_t  b,
    input  xlen_t  compare_result,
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

  xlen_t pc;
  xlen_t fallthrough;
  xlen_t length;

  always_comb begin
    pc = vaddr_sext(uop.pc);
    length = uop.f.rvc ? 64'd2 : 64'd4;
    if (uop.f.fuse != FUSE_NONE) length = length + (uop.f.rvc2 ? 64'd2 : 64'd4);
    fallthrough = pc + length;
    link = fallthrough;

    if (uop.f.fuse == FUSE_AUIPC_JALR) begin
      target_full = (pc + {{32{uop.f.imm[31]}}, uop.f.imm}) & ~64'd1;
    end else if (uop.f.br_cond == BR_JALR) begin
      target_full = (a + {{32{uop.f.imm[31]}}, uop.f.imm}) & ~64'd1;
    end else begin
      target_full = pc + {{43{uop.f.br_offset[20]}}, uop.f.br_offset};
    end
    target = to_vaddr(target_full);

    case (uop.f.br_cond)
      BR_EQ: taken = a == b;
      BR_NE: taken = a != b;
      BR_LT: taken = $signed(a) < $signed(b);
      BR_GE: taken = $signed(a) >= $signed(b);
      BR_LTU: taken = a < b;
      BR_GEU: taken = a >= b;
      BR_CMP_EQZ: taken = compare_result == '0;
      BR_CMP_NEZ: taken = compare_result != '0;
      default: taken = 1'b1;
    endcase
    if (uop.f.fuse == FUSE_AUIPC_JALR) taken = 1'b1;

    redirect_pc = taken ? target : to_vaddr(fallthrough);

    if (uop.f.br_cond == BR_JALR && uop.f.fuse != FUSE_AUIPC_JALR) begin
      mispredict = !uop.pred.taken || uop.pred.target != target;
    end else begin
      mispredict = taken != uop.pred.taken || (taken && uop.pred.target != target);
    end
  end

endmodule
