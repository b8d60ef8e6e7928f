module dgf_tlb_formal_chk
  import dgf_pkg::*;
#(
    parameter int unsigned PORTS  = 1,
    parameter int unsigned MISSES = 1,
    parameter bit          SPLIT  = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [PORTS-1:0]            lookup_valid,
    input logic [PORTS-1:0][VPN_W-1:0] lookup_vpn,
    input logic [PORTS-1:0]            hit,

    input logic             req_valid,
    input logic             req_ready,
    input logic             req_id,
    input logic [VPN_W-1:0] req_vpn,
    input logic             resp_valid,
    input logic             resp_id,
    input logic             flush_all,
    input logic             flush_vpn_valid,
    input logic [VPN_W-1:0] flush_vpn,

    // entry and fault record writes, and the address they take
    input logic             fill,
    input logic             fault_write,
    input logic [VPN_W-1:0] miss_vpn,
    input logic             fault_valid
);

  logic flush;
  logic answer;
  logic request_slot;
  logic answer_slot;
  logic [1:0] walk_out;
  logic [1:0][VPN_W-1:0] walk_vpn;

  // a tlb with one miss register leaves the ids undriven
  assign request_slot = (MISSES > 1) ? req_id : 1'b0;
  assign answer_slot  = (MISSES > 1) ? resp_id : 1'b0;
  assign flush        = flush_all || flush_vpn_valid;
  assign answer       = walk_out[answer_slot] && resp_valid && !flush;

  // the walks taken since the last flush and not yet answered
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      walk_out <= '0;
    end else begin
      if (resp_valid) begin
        walk_out[answer_slot] <= 1'b0;
      end
      if (req_valid && req_ready) begin
        walk_out[request_slot] <= 1'b1;
        walk_vpn[request_slot] <= req_vpn;
      end
    end
  end

  // addresses that nothing may hit until the next answer
  logic cleared_all;
  logic cleared_one;
  logic cleared_fault;
  logic [VPN_W-1:0] cleared_vpn;

  always_ff @(posedge clk) begin
    if (!rst_n || flush_all) begin
      cleared_all   <= 1'b1;
      cleared_one   <= 1'b0;
      cleared_fault <= 1'b1;
    end else if (flush_vpn_valid) begin
      cleared_one   <= 1'b1;
      cleared_fault <= 1'b1;
      cleared_vpn   <= flush_vpn;
    end else if (answer) begin
      cleared_all   <= 1'b0;
      cleared_one   <= 1'b0;
      cleared_fault <= 1'b0;
    end
  end

  // only the answer to the walk out writes, and with the address it asked for
  assert property (@(posedge clk) disable iff (!rst_n) fill || fault_write |-> answer)
  else $error("%m: entry or fault record written with no walk out, or in a flush");

  assert property (@(posedge clk) disable iff (!rst_n) fill || fault_write |->
      miss_vpn == walk_vpn[answer_slot])
  else $error("%m: fill for %h, but the walk out asked for %h", miss_vpn, walk_vpn[answer_slot]);

  // a flush drops the walk in flight, the fault record and every entry it names
  assert property (@(posedge clk) disable iff (!rst_n) cleared_fault |-> !fault_valid)
  else $error("%m: fault record kept across a flush");

  // the lookup that hit answers, made a cycle earlier in a split tlb
  logic [PORTS-1:0]            answered_valid;
  logic [PORTS-1:0][VPN_W-1:0] answered_vpn;

  if (SPLIT) begin : g_split
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        answered_valid <= '0;
      end else begin
        answered_valid <= lookup_valid;
      end
      answered_vpn <= lookup_vpn;
    end
  end else begin : g_same
    assign answered_valid = lookup_valid;
    assign answered_vpn   = lookup_vpn;
  end

  // A split lookup is checked against the cleared state of its use cycle, which includes a
  // flush in its lookup cycle, because such a lookup must read as a miss.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n)
        answered_valid[p] && (cleared_all || (cleared_one && answered_vpn[p] == cleared_vpn)) |->
        !hit[p])
    else $error("%m: port %0d hit %h after a flush, before any walk answered", p, answered_vpn[p]);
  end

  // one walk out for each miss register
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !walk_out[request_slot])
  else $error("%m: miss request while the walk of its register is out");

endmodule

bind dgf_tlb dgf_tlb_formal_chk #(
    .PORTS (PORTS),
    .MISSES(MISSES),
    .SPLIT (SPLIT)
) tlb_formal_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .lookup_valid   (lookup_valid),
    .lookup_vpn     (lookup_vpn),
    .hit            (hit),
    .req_valid      (mmu.req_valid),
    .req_ready      (mmu.req_ready),
    .req_id         (mmu.req_id),
    .req_vpn        (mmu.req_vpn),
    .resp_valid     (mmu.resp_valid),
    .resp_id        (mmu.resp_id),
    .flush_all      (mmu.flush_all),
    .flush_vpn_valid(mmu.flush_vpn_valid),
    .flush_vpn      (mmu.flush_vpn),
    .fill           (fill),
    .fault_write    (fault_write),
    .miss_vpn       (answer_vpn),
    .fault_valid    (|fault_valid)
);
