module dgf_fpu_chk
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic fp1_valid,
    input fu_e  fp1_fu,
    input logic fp1_busy,

    input logic  div_request,
    input logic  div_grant,
    input preg_t div_pdst,

    input logic wb_fp0_valid,
    input logic wb_fp1_valid,
    input logic wb_fp1_int_valid,
    input logic done_fp0_valid,
    input logic done_fp1_valid,

    input logic       int_live,
    input logic [1:0] pops,
    input logic [2:0] pending_count
);

  localparam int QueueDepth = 4;

  // control outputs
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wb_fp0_valid, wb_fp1_valid, wb_fp1_int_valid, done_fp0_valid, done_fp1_valid, div_request}
  ))
  else $error("%m: unknown write or completion valid");

  // issue sends no divide while the divider is busy
  assert property (@(posedge clk) disable iff (!rst_n) fp1_valid && fp1_fu == FU_FDIV |-> !fp1_busy)
  else $error("%m: divide issued to a busy divider");

  // divider slot requests
  assert property (@(posedge clk) disable iff (!rst_n) div_request |-> !$isunknown(div_pdst))
  else $error("%m: unknown divider destination");

  assert property (@(posedge clk) disable iff (!rst_n) div_request && div_grant |=> !div_request)
  else $error("%m: divider asks again after its grant");

  // completion queue
  assert property (@(posedge clk) disable iff (!rst_n) pending_count <= 3'(QueueDepth))
  else $error("%m: completion queue count out of range");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(int_live && pending_count == 3'(QueueDepth) && pops == '0))
  else $error("%m: completion queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) 3'(pops) <= pending_count)
  else $error("%m: completion queue pops more than it holds");

endmodule
