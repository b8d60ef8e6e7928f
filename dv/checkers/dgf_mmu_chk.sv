module dgf_mmu_chk
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [1:0] tlb_req_valid,
    input logic [1:0] tlb_req_ready,
    input logic [1:0] tlb_req_id,
    input logic [1:0] tlb_resp_valid,
    input logic [1:0] tlb_resp_id,
    input logic       flush_all,
    input logic       flush_vpn_valid,

    input logic                ptw_req_valid,
    input logic                ptw_req_ready,
    input logic                ptw_req_id,
    input logic  [PADDR_W-1:3] ptw_req_paddr,
    input logic                ptw_req_update,
    input xlen_t               ptw_req_expected,
    input logic  [        7:0] ptw_req_set_bits,
    input logic                ptw_resp_valid,
    input logic                ptw_resp_id,

    input logic sfence_request,
    input logic sfence_done,

    // walkers that will answer, and the regime each one walks in
    input logic  [1:0]            walker_idle,
    input logic  [1:0]            walker_aborted,
    input logic  [1:0][VPN_W-1:0] walker_vpn,
    input priv_e [1:0]            walker_priv,
    input logic  [3:0]            satp_mode
);

  logic flush;
  assign flush = flush_all || flush_vpn_valid;

  // page-table requests hold still until taken
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ptw_req_valid))
  else $error("%m: unknown ptw request valid");

  assert property (@(posedge clk) disable iff (!rst_n) ptw_req_valid && !ptw_req_ready |=>
      ptw_req_valid && $stable(
      {ptw_req_id, ptw_req_paddr, ptw_req_update, ptw_req_expected, ptw_req_set_bits}
  ))
  else $error("%m: ptw request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) ptw_req_valid && ptw_req_update |->
      ptw_req_set_bits != '0)
  else $error("%m: ptw update sets no bit");

  // one page-table request out per walker
  logic [1:0] ptw_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptw_out <= '0;
    end else begin
      for (int w = 0; w < 2; w++) begin
        if (ptw_req_valid && ptw_req_ready && (ptw_req_id == 1'(w))) begin
          assert (!ptw_out[w] || (ptw_resp_valid && ptw_resp_id == 1'(w)))
          else $error("%m: walker %0d sent a second ptw request", w);
          ptw_out[w] <= 1'b1;
        end else if (ptw_resp_valid && (ptw_resp_id == 1'(w))) begin
          ptw_out[w] <= 1'b0;
        end
      end
    end
  end

  // each request id of a tlb gets one answer for each request taken, none once a flush dropped it
  logic [1:0][1:0] tlb_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tlb_out <= '0;
    end else begin
      for (int t = 0; t < 2; t++) begin
        if (tlb_resp_valid[t]) begin
          assert (tlb_out[t][tlb_resp_id[t]])
          else $error("%m: tlb %0d answered id %0d with no request out", t, tlb_resp_id[t]);
        end
        if (flush) begin
          tlb_out[t] <= '0;
        end else if (tlb_resp_valid[t]) begin
          tlb_out[t][tlb_resp_id[t]] <= 1'b0;
        end
        if (tlb_req_valid[t] && tlb_req_ready[t]) begin
          assert (!tlb_out[t][tlb_req_id[t]] ||
                  (tlb_resp_valid[t] && (tlb_resp_id[t] == tlb_req_id[t])))
          else $error("%m: tlb %0d had a second request with id %0d taken", t, tlb_req_id[t]);
          tlb_out[t][tlb_req_id[t]] <= 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) flush |-> tlb_resp_valid == '0 &&
      tlb_req_ready == '0)
  else $error("%m: answer or request taken in a flush cycle");

  assert property (@(posedge clk) disable iff (!rst_n) !(flush_all && flush_vpn_valid))
  else $error("%m: both flush kinds at once");

  // No page is walked by both walkers at once. A walker reads as busy in a flush cycle and while
  // an aborted read drains, and neither case counts.
  logic [1:0] walker_busy;
  logic [1:0] walker_machine;

  assign walker_busy = ~walker_idle & ~walker_aborted & {2{!flush}};

  logic [1:0] walker_identity;

  for (genvar w = 0; w < 2; w++) begin : g_regime
    assign walker_machine[w]  = walker_priv[w] == PRIV_M;
    assign walker_identity[w] = walker_machine[w] || !(satp_mode inside {4'd8, 4'd9});
  end

  assert property (@(posedge clk) disable iff (!rst_n || flush) !(&walker_busy &&
      walker_vpn[0] == walker_vpn[1] && walker_machine[0] == walker_machine[1] &&
      walker_identity[0] == walker_identity[1]))
  else $error("%m: both walkers walk page %h", walker_vpn[0]);

  // With both walkers idle the requests out are answered or walked within a few cycles, since
  // a probe and a walker start take only a few. The count restarts at every answer, so a stream
  // of L2 TLB hits does not add up.
  localparam int unsigned IdleLimit = 16;
  int unsigned idle_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !(|tlb_out) || !(&walker_idle) || (|tlb_resp_valid)) begin
      idle_cycles <= 0;
    end else begin
      idle_cycles <= idle_cycles + 1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) idle_cycles < IdleLimit)
  else $error("%m: a request waits with both walkers idle");

  // sfence: done follows the request and a flush
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sfence_request
  ) |-> ##[1:4] flush ##[1:4] sfence_done)
  else $error("%m: sfence not flushed and done in time");

  assert property (@(posedge clk) disable iff (!rst_n) sfence_done |-> sfence_request)
  else $error("%m: sfence done without a request");

  // sfence.vma while both walkers wait for a pte, taken or not; a test that
  // depends on it names +expect_busy_sfence
  int unsigned busy_sfences = 0;
  logic sfence_request_last;
  logic [1:0] walker_waiting;

  always_comb begin
    walker_waiting = ptw_out;
    if (ptw_req_valid) walker_waiting[ptw_req_id] = 1'b1;
  end

  always_ff @(posedge clk) begin
    sfence_request_last <= rst_n && sfence_request;
    if (rst_n && sfence_request && !sfence_request_last && walker_waiting == 2'b11) begin
      busy_sfences <= busy_sfences + 1;
    end
  end

  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      sfence_request
  ) && walker_waiting == 2'b11);

  final begin
    if ($test$plusargs("expect_busy_sfence")) begin
      $display("%m: %0d sfence.vma with both walkers busy", busy_sfences);
      if (busy_sfences == 0) $error("%m: no sfence.vma found both walkers busy");
    end
  end

endmodule
