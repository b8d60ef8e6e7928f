module dgf_issue_chk
  import dgf_pkg::*;
  import dgf_issue_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_PIPES-1:0][QUEUE_WRITES-1:0] dispatch_valid,
    input logic [NUM_PIPES-1:0][             3:0] dispatch_free,

    input logic  [NUM_INT_WB-1:0] int_wb_valid,
    input preg_t [NUM_INT_WB-1:0] int_wb_pdst,
    input logic  [ NUM_FP_WB-1:0] fp_wb_valid,
    input preg_t [ NUM_FP_WB-1:0] fp_wb_pdst,

    input logic     [LANES-1:0]                       ex_valid_q,
    input uop_t     [LANES-1:0]                       ex_uop_q,
    input logic     [LANES-1:0][SRCS-1:0]             ex_bypass_q,
    input logic     [LANES-1:0][SRCS-1:0][PORT_W-1:0] ex_port_q,
    input lane_op_t [LANES-1:0]                       rf2_q,
    input logic     [LANES-1:0]                       ex_valid_d,

    input logic    [LANES-1:0] sel_valid,
    input uop_t    [LANES-1:0] sel_uop,
    input logic                alubr_wake,
    input logic                csr_wake,
    input logic                head_valid,
    input rob_id_t             head,

    input logic    flush_valid,
    input brmask_t kill_mask,

    input logic int_div_grant,
    input logic fp_div_grant,
    input logic fp_div_to_int
);

  function automatic logic port_has(logic is_fp, logic [PORT_W-1:0] port, preg_t preg,
                                    logic [NUM_INT_WB-1:0] iv, preg_t [NUM_INT_WB-1:0] ip,
                                    logic [NUM_FP_WB-1:0] fv, preg_t [NUM_FP_WB-1:0] fp);
    if (is_fp) return port < PORT_W'(NUM_FP_WB) && fv[port[1:0]] && fp[port[1:0]] == preg;
    return port < PORT_W'(NUM_INT_WB) && iv[port] && ip[port] == preg;
  endfunction

  // dispatch never writes past a queue's free count
  for (genvar q = 0; q < NUM_PIPES; q++) begin : g_queue
    assert property (@(posedge clk) disable iff (!rst_n) 32'($countones(
        dispatch_valid[q]
    )) <= 32'(dispatch_free[q]))
    else $error("%m: queue %0d written beyond its free entries", q);
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar s = 0; s < SRCS; s++) begin : g_src
      // every operand taken from the bypass in EX has its producer on the
      // named write port in that cycle
      assert property (@(posedge clk) disable iff (!rst_n)
          ex_valid_q[l] && !flush_valid && !(|(ex_uop_q[l].brmask & kill_mask)) &&
          ex_bypass_q[l][s] |->
          port_has(
          src_fp(
              ex_uop_q[l], s
          ),
          ex_port_q[l][s],
          src_preg(
              ex_uop_q[l], s
          ),
          int_wb_valid,
          int_wb_pdst,
          fp_wb_valid,
          fp_wb_pdst
      ))
      else
        $error(
            "%m: lane %0d operand %0d bypassed from port %0d without its producer",
            l,
            s,
            ex_port_q[l][s]
        );

      // and likewise for an operand captured in RF2
      assert property (@(posedge clk) disable iff (!rst_n)
          ex_valid_d[l] && rf2_q[l].kind[s] == SRC_RF2 |->
          port_has(
          src_fp(
              rf2_q[l].uop, s
          ),
          rf2_q[l].port[s],
          src_preg(
              rf2_q[l].uop, s
          ),
          int_wb_valid,
          int_wb_pdst,
          fp_wb_valid,
          fp_wb_pdst
      ))
      else $error("%m: lane %0d operand %0d captured in RF2 without its producer", l, s);
    end

    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ex_valid_q[l]))
    else $error("%m: unknown exec valid on lane %0d", l);
  end

  // csr access and sfence issue only at the rob head
  assert property (@(posedge clk) disable iff (!rst_n) sel_valid[LANE_ALUBR] && is_head_op(
      sel_uop[LANE_ALUBR]
  ) |-> head_valid && head == sel_uop[LANE_ALUBR].rob)
  else $error("%m: head-only micro-op selected away from the head");

  // a divider grant and a select never book the same shared write slot
  assert property (@(posedge clk) disable iff (!rst_n)
      int_div_grant |-> !(sel_valid[LANE_MULDIV] && sel_uop[LANE_MULDIV].f.fu == FU_MUL))
  else $error("%m: multiply selected into the divider's write slot");

  assert property (@(posedge clk) disable iff (!rst_n)
      fp_div_grant && !fp_div_to_int |->
      !(sel_valid[LANE_MULDIV] && sel_uop[LANE_MULDIV].f.fu == FU_I2F))
  else $error("%m: conversion selected into the fp divider's write slot");

  // the two share one wake slot in the queues
  assert property (@(posedge clk) disable iff (!rst_n) !(alubr_wake && csr_wake))
  else $error("%m: csr wake in the same cycle as an alu-br wake");

endmodule
