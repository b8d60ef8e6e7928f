module dgf_tb_axi_checker
  import dgf_tb_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [  IdWidth-1:0] axi_awid,
    input logic [AddrWidth-1:0] axi_awaddr,
    input logic [          7:0] axi_awlen,
    input logic [          2:0] axi_awsize,
    input logic [          1:0] axi_awburst,
    input logic                 axi_awlock,
    input logic [          3:0] axi_awcache,
    input logic [          2:0] axi_awprot,
    input logic                 axi_awvalid,
    input logic                 axi_awready,
    input logic [DataWidth-1:0] axi_wdata,
    input logic [StrbWidth-1:0] axi_wstrb,
    input logic                 axi_wlast,
    input logic                 axi_wvalid,
    input logic                 axi_wready,
    input logic [  IdWidth-1:0] axi_bid,
    input logic [          1:0] axi_bresp,
    input logic                 axi_bvalid,
    input logic                 axi_bready,
    input logic [  IdWidth-1:0] axi_arid,
    input logic [AddrWidth-1:0] axi_araddr,
    input logic [          7:0] axi_arlen,
    input logic [          2:0] axi_arsize,
    input logic [          1:0] axi_arburst,
    input logic                 axi_arlock,
    input logic [          3:0] axi_arcache,
    input logic [          2:0] axi_arprot,
    input logic                 axi_arvalid,
    input logic                 axi_arready,
    input logic [  IdWidth-1:0] axi_rid,
    input logic [DataWidth-1:0] axi_rdata,
    input logic [          1:0] axi_rresp,
    input logic                 axi_rlast,
    input logic                 axi_rvalid,
    input logic                 axi_rready,
    input logic                 b_held
);

  // declared values stand for a run that starts every variable at random
  /* verilator lint_off PROCASSINIT */
  bit in_reset = 1'b0;
  logic [7:0] aw_lens[$];
  logic [7:0] w_len;
  logic w_len_known;
  logic [2:0] w_beat;
  int w_ahead;
  logic [15:0] reads_open;
  logic [15:0] write_addresses;
  logic [15:0] write_bursts;
  logic [15:0] write_responses;
  logic [15:0] writes_open;
  logic [IdWidth+AddrWidth+8+3+2+1+4+3-1:0] aw_payload;
  logic [IdWidth+AddrWidth+8+3+2+1+4+3-1:0] ar_payload;
  logic [DataWidth+StrbWidth:0] w_payload;
  logic [IdWidth+DataWidth+2:0] r_payload;
  logic [IdWidth+1:0] b_payload;

  // a request the contract allows: a line burst or one naturally aligned uncached beat
  function automatic bit legal(logic [IdWidth-1:0] id, logic [AddrWidth-1:0] addr, logic [7:0] len,
                               logic [2:0] size, logic [1:0] burst, logic lock);
    if (burst != BurstIncr || lock != 1'b0) return 1'b0;
    if (int'(id) < LineIds) return len == LineLen && size == LineSize && addr[5:0] == '0;
    if (id == UncachedId)
      return len == '0 && size <= 3'd3 && (addr & ((40'd1 << size) - 40'd1)) == '0;
    return 1'b0;
  endfunction

  // the first reset cycle is allowed to show the valids of the cycle before
  always @(posedge clk) in_reset <= !rst_n;

  // write beats against the burst they belong to; the queue is kept with blocking updates
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_ahead = 0;
      w_beat <= '0;
    end else begin
      if (axi_wvalid && axi_wready) begin
        w_beat <= axi_wlast ? '0 : w_beat + 3'd1;
        if (axi_wlast) begin
          if (aw_lens.size() != 0) void'(aw_lens.pop_front());
          else w_ahead++;
        end
      end
      if (axi_awvalid && axi_awready) begin
        if (w_ahead != 0) w_ahead--;
        else aw_lens.push_back(axi_awlen);
      end
    end
    w_len_known <= aw_lens.size() != 0;
    w_len <= aw_lens.size() != 0 ? aw_lens[0] : '0;
  end
  /* verilator lint_on BLKSEQ */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_open <= '0;
    end else begin
      reads_open <= reads_open + 16'(axi_arvalid && axi_arready) - 16'(axi_rvalid && axi_rready && axi_rlast);
    end
  end

  // a write is open from its address and last data beat to its response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_addresses <= '0;
      write_bursts <= '0;
      write_responses <= '0;
    end else begin
      write_addresses <= write_addresses + 16'(axi_awvalid && axi_awready);
      write_bursts <= write_bursts + 16'(axi_wvalid && axi_wready && axi_wlast);
      write_responses <= write_responses + 16'(axi_bvalid && axi_bready);
    end
  end

  assign writes_open = (write_addresses < write_bursts ? write_addresses : write_bursts) -
      write_responses;

  // nothing moves in reset
  no_valid_in_reset :
  assert property (@(posedge clk) in_reset && !rst_n |-> !axi_awvalid && !axi_wvalid && !axi_arvalid)
  else fail("axi: master valid asserted in reset");
  no_ready_in_reset :
  assert property (@(posedge clk) in_reset && !rst_n |-> !axi_bready && !axi_rready)
  else fail("axi: master ready asserted in reset");

  // payloads hold while waiting
  assign aw_payload = {
    axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awlock, axi_awcache, axi_awprot
  };
  assign ar_payload = {
    axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arlock, axi_arcache, axi_arprot
  };
  assign w_payload = {axi_wdata, axi_wstrb, axi_wlast};
  assign r_payload = {axi_rid, axi_rdata, axi_rresp, axi_rlast};
  assign b_payload = {axi_bid, axi_bresp};

  // verilog_format: off
  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid && !axi_awready |=> axi_awvalid && $stable(aw_payload))
  else fail("axi: AW dropped or changed before it was taken");
  w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && !axi_wready |=> axi_wvalid && $stable(w_payload))
  else fail("axi: W dropped or changed before it was taken");
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid && !axi_arready |=> axi_arvalid && $stable(ar_payload))
  else fail("axi: AR dropped or changed before it was taken");
  r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_rvalid && !axi_rready |=> axi_rvalid && $stable(r_payload))
  else fail("axi: R dropped or changed before it was taken");
  b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_bvalid && !axi_bready |=> axi_bvalid && $stable(b_payload))
  else fail("axi: B dropped or changed before it was taken");

  // request shapes
  aw_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_awvalid |-> legal(axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awlock))
  else fail($sformatf("axi: AW id %0d addr %010h len %0d size %0d burst %0d lock %0d outside the contract",
                      $sampled(axi_awid), $sampled(axi_awaddr), $sampled(axi_awlen),
                      $sampled(axi_awsize), $sampled(axi_awburst), $sampled(axi_awlock)));
  ar_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_arvalid |-> legal(axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arlock))
  else fail($sformatf("axi: AR id %0d addr %010h len %0d size %0d burst %0d lock %0d outside the contract",
                      $sampled(axi_arid), $sampled(axi_araddr), $sampled(axi_arlen),
                      $sampled(axi_arsize), $sampled(axi_arburst), $sampled(axi_arlock)));

  // wlast exactly on the last beat
  w_beats_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> w_beat <= 3'(LineLen))
  else fail("axi: more than four write beats without wlast");
  w_last_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
    axi_wvalid && w_len_known |-> axi_wlast == (8'(w_beat) == w_len))
  else fail($sformatf("axi: wlast %0d on beat %0d of a burst of awlen %0d", $sampled(axi_wlast),
                      $sampled(w_beat), $sampled(w_len)));

  // no read data without a request
  r_requested :
  assert property (@(posedge clk) disable iff (!rst_n) axi_rvalid |-> reads_open != 0)
  else fail("axi: read data with no read outstanding");

  // no write response without a write
  b_requested :
  assert property (@(posedge clk) disable iff (!rst_n) axi_bvalid |-> writes_open != 0)
  else fail("axi: write response with no write outstanding");
  b_held_open :
  assert property (@(posedge clk) disable iff (!rst_n) b_held |-> writes_open != 0 && !axi_bvalid)
  else fail("axi: memory model reports a held write response with none open");
  // verilog_format: on

  // stimulus seen
  cover_ar_stall :
  cover property (@(posedge clk) disable iff (!rst_n) axi_arvalid && !axi_arready);
  cover_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) axi_awvalid && !axi_awready);
  cover_w_stall :
  cover property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !axi_wready);
  cover_r_stall :
  cover property (@(posedge clk) disable iff (!rst_n) axi_rvalid && !axi_rready);
  cover_b_stall :
  cover property (@(posedge clk) disable iff (!rst_n) b_held && writes_open != 0);
  cover_b_ready_low :
  cover property (@(posedge clk) disable iff (!rst_n) axi_bvalid && !axi_bready);
  cover_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) axi_wvalid && !w_len_known);
  cover_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) axi_rvalid && axi_rready && axi_rresp != RespOkay);
  cover_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) axi_bvalid && axi_bready && axi_bresp != RespOkay);
  cover_uncached_read :
  cover property (@(posedge clk) disable iff (!rst_n) axi_arvalid && axi_arready && axi_arid == UncachedId);
  cover_uncached_write :
  cover property (@(posedge clk) disable iff (!rst_n) axi_awvalid && axi_awready && axi_awid == UncachedId);
  cover_many_reads :
  cover property (@(posedge clk) disable iff (!rst_n) reads_open >= 16'd10);
  cover_reset_in_traffic :
  cover property (@(posedge clk) rst_n && reads_open != 0 ##1 !rst_n);

endmodule
