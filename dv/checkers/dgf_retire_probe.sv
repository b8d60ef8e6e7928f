// fills the retire report from the rob's commit trace and the register files
// the register files are read by hierarchical reference, so this module is
// bound into dgf_core and never synthesized
`ifndef DGF_INT_RF
`define DGF_INT_RF u_issue.u_read.u_int_file.regs
`endif
`ifndef DGF_FP_RF
`define DGF_FP_RF u_issue.u_read.u_fp_file.regs
`endif

module dgf_retire_probe
  import dgf_pkg::*;
(
    input logic clk,
    dgf_trace_if.monitor trace
);

  dgf_retire_if retire ();

  function automatic xlen_t int_value(preg_t index);
    return (index == '0) ? '0 : `DGF_INT_RF[index];
  endfunction

  function automatic xlen_t fp_value(preg_t index);
    return `DGF_FP_RF[index];
  endfunction

  always_comb begin
    for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
      retire.valid[slot] = trace.valid[slot];
      retire.pc[slot] = trace.pc[slot];
      retire.insn[slot] = trace.insn[slot];
      retire.fused[slot] = trace.fused[slot];
      retire.insn2[slot] = trace.insn2[slot];
      retire.insn2_pc[slot] = trace.pc[slot] + ((trace.insn[slot][1:0] == 2'b11) ? 64'd4 : 64'd2);
      retire.rd_valid[slot] = trace.rd_valid[slot];
      retire.rd_fp[slot] = trace.rd_fp[slot];
      retire.rd[slot] = trace.rd[slot];
      retire.rd_value[slot] = trace.rd_fp[slot] ? fp_value(trace.pdst[slot])
                                                : int_value(trace.pdst[slot]);
      retire.store_valid[slot] = trace.store_valid[slot];
      retire.store_paddr[slot] = trace.store_paddr[slot];
      retire.store_data[slot] = trace.store_data[slot];
      retire.store_size[slot] = trace.store_size[slot];
      retire.csr_valid[slot] = trace.csr_valid[slot];
      retire.csr_addr[slot] = trace.csr_addr[slot];
      retire.csr_value[slot] = trace.csr_value[slot];
    end
    retire.trap_valid = trace.trap_valid;
    retire.trap_interrupt = trace.trap_interrupt;
    retire.trap_cause = trace.trap_cause;
    retire.trap_tval = trace.trap_tval;
    retire.trap_epc = trace.trap_epc;
    retire.trap_insn = trace.trap_insn;
  end

endmodule

bind dgf_core dgf_retire_probe u_retire_probe (
    .clk  (clk),
    .trace(trace.monitor)
);
