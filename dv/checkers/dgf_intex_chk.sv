module dgf_intex_chk
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic muldiv_valid,
    input uop_t muldiv_uop,
    input logic muldiv_busy,
    input logic alubr_valid,
    input logic csr_valid_q,

    input logic mul_alive,
    input logic div_alive,
    input logic fp1_int_valid,

    input logic div_request,
    input logic div_grant,

    input logic   branch_valid,
    input logic   branch_mispredict,
    input brtag_t branch_tag,
    input logic   flush_valid,

    input logic [3:0] done_valid,
    input logic [2:0] wb_valid
);

  // the shared write port has one writer a cycle
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {mul_alive, div_alive, fp1_int_valid}
  ) <= 1)
  else $error("%m: shared write port driven twice");

  // one divide at a time
  assert property (@(posedge clk) disable iff (!rst_n)
      muldiv_valid && muldiv_uop.f.fu == FU_DIV |-> !muldiv_busy)
  else $error("%m: divide started while the divider is busy");

  // a divide writes exactly six cycles after its grant
  assert property (@(posedge clk) disable iff (!rst_n) div_alive |-> $past(
      div_request && div_grant, 6
  ))
  else $error("%m: divide written without a grant six cycles before");

  // branch mask of the divide in flight, kept apart from the divider's own
  logic    div_start;
  brmask_t div_mask;
  brmask_t div_mask_q;
  logic    div_kill;

  assign div_start = muldiv_valid && muldiv_uop.f.fu == FU_DIV;
  assign div_mask  = div_start ? muldiv_uop.brmask : div_mask_q;
  assign div_kill  = flush_valid || (branch_valid && branch_mispredict && div_mask[branch_tag]);

  always_ff @(posedge clk) div_mask_q <= clear_tag(div_mask, branch_valid, branch_tag);

  // a granted divide writes on time unless a flush or its branch kills it first
  assert property (@(posedge clk) disable iff (!rst_n)
      div_request && div_grant |-> (##[0:6] div_kill) or (##6 div_alive))
  else $error("%m: granted divide did not write on time");

  assert property (@(posedge clk) disable iff (!rst_n) div_alive |-> !div_kill)
  else $error("%m: killed divide written");

  // issue leaves alu-br empty in a csr's second cycle
  assert property (@(posedge clk) disable iff (!rst_n) csr_valid_q |-> !alubr_valid)
  else $error("%m: micro-op in alu-br during a csr read");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {done_valid, wb_valid, branch_valid, div_request}
  ))
  else $error("%m: unknown control output");

  assert property (@(posedge clk) disable iff (!rst_n) branch_valid |-> !$isunknown(
      {branch_mispredict, branch_tag}
  ))
  else $error("%m: unknown branch outcome");

endmodule
