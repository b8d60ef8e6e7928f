module dgf_tlb_chk
  import dgf_pkg::*;
#(
    parameter int unsigned PORTS = 1,
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned MISSES = 1,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    input priv_e       priv,
    input logic  [3:0] satp_mode,

    input logic [PORTS-1:0] lookup_valid,
    input logic [PORTS-1:0][VPN_W-1:0] lookup_vpn,
    // lookups whose results show this cycle, a cycle after lookup_valid in a split tlb
    input logic [PORTS-1:0] result_valid,
    input logic [PORTS-1:0] hit,
    input logic [PORTS-1:0] page_fault,
    input logic [PORTS-1:0] access_fault,
    input logic [PORTS-1:0] dirty_needed,

    input logic                req_valid,
    input logic                req_ready,
    input logic    [VPN_W-1:0] req_vpn,
    input access_e             req_access,
    input logic                req_dirty,
    input priv_e               req_priv,
    input logic                resp_valid,
    input logic                flush_all,
    input logic                flush_vpn_valid,

    // entries and the winner of each lookup
    input logic       [ENTRIES-1:0]              valid,
    input logic       [ENTRIES-1:0][  VPN_W-1:0] tag,
    input logic       [ENTRIES-1:0]              tag_machine,
    input tlb_entry_t [ENTRIES-1:0]              entry,
    input logic       [  PORTS-1:0][ENTRIES-1:0] match_first,
    input logic       [ MISSES-1:0]              busy,
    input logic                                  miss_launch
);

  logic flush;
  assign flush = flush_all || flush_vpn_valid;

  // lookup results
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n) result_valid[p] |-> !$isunknown(
        {hit[p], page_fault[p], access_fault[p], dirty_needed[p]}
    ))
    else $error("%m: unknown lookup result on port %0d", p);

    // d is set before the pmp check, as the walk does, so dirty_needed may come with an
    // access fault
    assert property (@(posedge clk) disable iff (!rst_n) result_valid[p] && hit[p] &&
        page_fault[p] |-> !access_fault[p] && !dirty_needed[p])
    else $error("%m: page fault with another outcome on port %0d", p);

    assert property (@(posedge clk) disable iff (!rst_n) result_valid[p] && !hit[p] |->
        !page_fault[p] && !access_fault[p] && !dirty_needed[p])
    else $error("%m: a miss reports a fault on port %0d", p);
  end

  // Reference winner of each lookup: the lowest valid entry of the current regime whose page
  // holds the address. Pages are compared by shifting off the bits below their size.
  logic identity_context;
  logic machine_context;

  assign machine_context  = priv == PRIV_M;
  assign identity_context = machine_context || !(satp_mode inside {4'd8, 4'd9});

  for (genvar p = 0; p < PORTS; p++) begin : g_winner
    logic found;
    logic [IndexWidth-1:0] winner;

    always_comb begin
      found  = 1'b0;
      winner = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        automatic int unsigned shift = 9 * int'(entry[e].level);
        if (!found && valid[e] && entry[e].identity == identity_context &&
            tag_machine[e] == machine_context &&
            (lookup_vpn[p] >> shift) == (tag[e] >> shift)) begin
          found  = 1'b1;
          winner = IndexWidth'(e);
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) lookup_valid[p] |-> $onehot0(
        match_first[p]
    ) && (|match_first[p]) == found && (!found || match_first[p][winner]))
    else
      $error(
          "%m: port %0d chose entries %h, expected %0d (hit %b)", p, match_first[p], winner, found
      );
  end

  // a miss request holds still until taken, unless a flush drops it
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready && !flush |=>
      req_valid && $stable(
      {req_vpn, req_access, req_dirty, req_priv}
  ))
  else $error("%m: miss request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_dirty |->
      req_access == ACCESS_STORE)
  else $error("%m: dirty request for a load or fetch");

  assert property (@(posedge clk) disable iff (!rst_n) miss_launch |-> !(&busy) && !flush)
  else $error("%m: miss launched with every miss register busy or in a flush");

  // at most MISSES requests out
  int unsigned out;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out <= 0;
    end else begin
      out <= out + int'(req_valid && req_ready) - int'(resp_valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> out < MISSES)
  else $error("%m: miss request with %0d out", out);

  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |-> out > 0 && !flush)
  else $error("%m: answer with no request out, or in a flush cycle");

endmodule
