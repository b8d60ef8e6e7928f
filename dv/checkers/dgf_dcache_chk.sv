module dgf_dcache_chk
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic load_hit,
    input logic load_miss,
    input logic load_nack,
    input logic refill_valid,

    input logic store_valid,
    input logic store_ready,
    input logic [PADDR_W-1:3] store_paddr,
    input xlen_t store_data,
    input logic [7:0] store_mask,
    input logic store_done,

    input logic head_valid,
    input logic head_ready,
    input logic head_resp_valid,

    input logic ptw_req_valid,
    input logic ptw_req_ready,
    input logic ptw_req_id,
    input logic ptw_resp_valid,
    input logic ptw_resp_id,

    input logic req_valid,
    input logic req_ready,
    input mem_kind_e req_kind,
    input paddr_t req_addr,
    input logic [L2_REQ_ID_W-1:0] req_id,
    input logic resp_valid,
    input mem_kind_e resp_kind,

    input logic install_active,
    input logic [1:0] install_phase,
    input logic install_dirty,
    input logic [DC_MSHRS-1:0][2:0] mshr_state,
    input logic [DC_MSHRS-1:0][PADDR_W-1:LINE_OFFSET_W] mshr_line,
    input logic wb_busy,
    input logic [PADDR_W-1:LINE_OFFSET_W] wb_line,
    input logic [DC_MSHRS-1:0] wb_hold,
    input logic [2:0] drain_head,
    input logic [2:0] drain_tail,
    input logic [2:0] drain_issue,

    input logic clean_request,
    input logic clean_done,

    input logic stride_write,
    input logic [7:0] stride_pc_hash
);

  // failed checks, read by the testbench before it reports a pass; the clocked checks
  // here are procedural blocks so they can share the count
  int failures = 0;

  // load outcomes are exclusive
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({load_hit, load_miss, load_nack}))
  else begin
    failures++;
    $error("%m: more than one load outcome");
  end

  // offered requests hold until taken
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=>
      req_valid && $stable(
      {req_kind, req_addr, req_id}
  ))
  else begin
    failures++;
    $error("%m: l2 request changed before it was taken");
  end

  assert property (@(posedge clk) disable iff (!rst_n) store_valid && !store_ready |=>
      store_valid && $stable(
      {store_paddr, store_data, store_mask}
  ))
  else begin
    failures++;
    $error("%m: store changed before it was taken");
  end

  // the l2 spaces line responses so the four-row install never overlaps
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid && (resp_kind == MEM_READ_LINE) |->
      !install_active || (install_phase == 2'd3))
  else begin
    failures++;
    $error("%m: line response during an install");
  end

  // the drain queue pointers keep their order
  logic [2:0] issued;
  logic [2:0] held;
  assign issued = drain_issue - drain_head;
  assign held   = drain_tail - drain_head;

  assert property (@(posedge clk) disable iff (!rst_n) (issued <= held) && (held <= 3'd4))
  else begin
    failures++;
    $error("%m: drain pointers out of order");
  end

  // one miss register per line
  always @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < DC_MSHRS; a++) begin
        for (int b = a + 1; b < DC_MSHRS; b++) begin
          assert (!((mshr_state[a] != '0) && (mshr_state[b] != '0) && (mshr_line[a] == mshr_line[b])))
          else begin
            failures++;
            $error("%m: miss registers %0d and %0d hold one line", a, b);
          end
        end
      end
    end
  end

  // a miss register whose line waits in the write-back buffer knows it from its allocation
  always @(posedge clk) begin
    if (rst_n && wb_busy) begin
      for (int m = 0; m < DC_MSHRS; m++) begin
        if ((mshr_state[m] != 3'd0) && (mshr_state[m] <= 3'd3) && (mshr_line[m] == wb_line)) begin
          assert (wb_hold[m])
          else begin
            failures++;
            $error("%m: miss register %0d holds the write-back buffer's line unmarked", m);
          end
        end
      end
    end
  end

  // one answer per head request, and per walker request of each walker
  logic head_out;
  logic [1:0] ptw_out;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_out <= 1'b0;
      ptw_out  <= '0;
    end else begin
      if (head_resp_valid) begin
        assert (head_out)
        else begin
          failures++;
          $error("%m: head response with nothing sent");
        end
      end
      if (ptw_resp_valid) begin
        assert (ptw_out[ptw_resp_id])
        else begin
          failures++;
          $error("%m: walker %0d response with nothing sent", ptw_resp_id);
        end
      end
      if (ptw_req_valid && ptw_req_ready) begin
        assert (!ptw_out[ptw_req_id] || (ptw_resp_valid && (ptw_resp_id == ptw_req_id)))
        else begin
          failures++;
          $error("%m: walker %0d sent a second read before its answer", ptw_req_id);
        end
      end
      if (head_valid && head_ready) head_out <= 1'b1;
      else if (head_resp_valid) head_out <= 1'b0;
      if (ptw_resp_valid) ptw_out[ptw_resp_id] <= 1'b0;
      if (ptw_req_valid && ptw_req_ready) ptw_out[ptw_req_id] <= 1'b1;
    end
  end

  // the install leaves the dirty bit alone, so the way it fills must already be clean
  assert property (@(posedge clk) disable iff (!rst_n)
      install_active && (install_phase == 2'd3) |-> !install_dirty)
  else begin
    failures++;
    $error("%m: a fill installs into a way still marked dirty");
  end

  assert property (@(posedge clk) disable iff (!rst_n) stride_write |-> (stride_pc_hash != '0))
  else begin
    failures++;
    $error("%m: a load without a pc hash trained the stride table");
  end

  cover property (@(posedge clk) disable iff (!rst_n) stride_write);

  assert property (@(posedge clk) disable iff (!rst_n) clean_done |-> clean_request)
  else begin
    failures++;
    $error("%m: clean done without a request");
  end

  cover property (@(posedge clk) disable iff (!rst_n) load_hit && store_done);
  cover property (@(posedge clk) disable iff (!rst_n) refill_valid && load_miss);

endmodule
