module dgf_l2_chk
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic walking,

    input logic [1:0] req_valid,
    input logic [1:0] req_ready,
    input logic [1:0] resp_valid,
    input logic [1:0] line_response,
    input logic icache_line_request,

    input logic [L2_MSHRS-1:0][2:0] mshr_state,
    input logic [L2_MSHRS-1:0][PADDR_W-1:LINE_OFFSET_W] mshr_line,
    input logic [3:0] slot_busy,
    input logic [3:0][PADDR_W-1:LINE_OFFSET_W] slot_line,

    input logic arvalid,
    input logic arready,
    input logic [AXI_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [7:0] arlen,
    input logic awvalid,
    input logic awready,
    input logic [AXI_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic wvalid,
    input logic wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic wlast,
    input logic rvalid,
    input logic [AXI_ID_W-1:0] rid,
    input logic rready,
    input logic rlast,
    input logic bvalid,
    input logic bready
);

  // failed checks, read by the testbench before it reports a pass; the clocked checks
  // here are procedural blocks so they can share the count
  int failures = 0;

  // axi valids hold with a stable payload until taken
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen}
  ))
  else begin
    failures++;
    $error("%m: read address changed before it was taken");
  end

  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr}
  ))
  else begin
    failures++;
    $error("%m: write address changed before it was taken");
  end

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wlast}
  ))
  else begin
    failures++;
    $error("%m: write data changed before it was taken");
  end

  // the i-cache asks only for lines, so its response data always comes from the banks
  assert property (@(posedge clk) disable iff (!rst_n) req_valid[0] |-> icache_line_request)
  else begin
    failures++;
    $error("%m: the i-cache sent a request other than a line read");
  end

  // nothing moves during the tag walk
  assert property (@(posedge clk) disable iff (!rst_n) walking |->
      !arvalid && !awvalid && !wvalid && !rready && !bready && (req_ready == '0))
  else begin
    failures++;
    $error("%m: transfer during the tag walk");
  end

  // a request is taken only while offered, and each port gets one response a cycle
  for (genvar p = 0; p < 2; p++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n) req_ready[p] |-> req_valid[p])
    else begin
      failures++;
      $error("%m: port %0d ready without a request", p);
    end

    assert property (@(posedge clk) disable iff (!rst_n) line_response[p] |=>
        !line_response[p] ##1 !line_response[p] ##1 !line_response[p])
    else begin
      failures++;
      $error("%m: line responses to port %0d closer than four cycles", p);
    end
  end

  // a write-back slot keeps its line from the eviction to the write response
  for (genvar s = 0; s < 4; s++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n) slot_busy[s] && $past(
        slot_busy[s]
    ) |-> $stable(
        slot_line[s]
    ))
    else begin
      failures++;
      $error("%m: write-back slot %0d changed its line while busy", s);
    end
  end

  // one miss register per line, one write-back per line, never both
  logic [L2_MSHRS-1:0] mshr_busy;
  always_comb begin
    for (int m = 0; m < L2_MSHRS; m++) mshr_busy[m] = (mshr_state[m] != 3'd0);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < L2_MSHRS; a++) begin
        for (int b = a + 1; b < L2_MSHRS; b++) begin
          assert (!(mshr_busy[a] && mshr_busy[b] && (mshr_line[a] == mshr_line[b])))
          else begin
            failures++;
            $error("%m: miss registers %0d and %0d hold one line", a, b);
          end
        end
        for (int s = 0; s < 4; s++) begin
          assert (!(mshr_busy[a] && slot_busy[s] && (mshr_line[a] == slot_line[s])))
          else begin
            failures++;
            $error("%m: line filled while its write-back is open");
          end
        end
      end
      for (int a = 0; a < 4; a++) begin
        for (int b = a + 1; b < 4; b++) begin
          assert (!(slot_busy[a] && slot_busy[b] && (slot_line[a] == slot_line[b])))
          else begin
            failures++;
            $error("%m: two write-backs of one line");
          end
        end
      end
    end
  end

  // beats are counted, so rlast only confirms the count
  logic [L2_MSHRS-1:0][1:0] beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      beats <= '0;
    end else if (rvalid && rready) begin
      if (rid == AXI_UNCACHED_ID) begin
        assert (rlast)
        else begin
          failures++;
          $error("%m: uncached read data without rlast");
        end
      end else begin
        assert (rlast == (beats[rid[3:0]] == 2'd3))
        else begin
          failures++;
          $error("%m: rlast on the wrong beat of a line fill");
        end
        beats[rid[3:0]] <= beats[rid[3:0]] + 1'b1;
      end
    end
  end

  cover property (@(posedge clk) disable iff (!rst_n) resp_valid[0] && resp_valid[1]);
  cover property (@(posedge clk) disable iff (!rst_n) bvalid && bready);

endmodule
