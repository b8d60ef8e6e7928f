module dgf_dispatch_chk
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [RENAME_WIDTH-1:0] renamed_valid,
    input logic [2:0] renamed_taken,
    input logic [NUM_PIPES-1:0][QUEUE_WRITES-1:0] queue_valid,
    input uop_t [NUM_PIPES-1:0][QUEUE_WRITES-1:0] queue_uop,
    input logic [NUM_PIPES-1:0][3:0] queue_free,
    input logic [RENAME_WIDTH-1:0] rob_valid,
    input logic [ROB_IDX_W:0] rob_free,
    input logic kill
);

  int unsigned uops;
  always_comb begin
    uops = 0;
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) uops += $countones(queue_valid[pipe]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) uops <= DISPATCH_UOPS)
  else $error("%m: %0d micro-ops in one cycle", uops);

  assert property (@(posedge clk) disable iff (!rst_n) kill |-> queue_valid == '0 && rob_valid == '0)
  else $error("%m: dispatch in a cycle that kills");

  assert property (@(posedge clk) disable iff (!rst_n)
      (rob_valid & (rob_valid + 1'b1)) == '0 && int'(renamed_taken) == $countones(
      rob_valid
  ))
  else $error("%m: rob allocation is not the taken prefix");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(rob_valid) <= int'(rob_free))
  else $error("%m: rob overfilled");

  assert property (@(posedge clk) disable iff (!rst_n) (rob_valid & ~renamed_valid) == '0)
  else $error("%m: allocated an empty slot");

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_valid[pipe][1] |-> queue_valid[pipe][0])
    else $error("%m: second queue slot without the first");

    assert property (@(posedge clk) disable iff (!rst_n) 4'($countones(
        queue_valid[pipe]
    )) <= queue_free[pipe])
    else $error("%m: queue overfilled");

    for (genvar write = 0; write < QUEUE_WRITES; write++) begin : g_write
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_valid[pipe][write] |-> int'(queue_uop[pipe][write].pipe) == pipe)
      else $error("%m: micro-op names another pipe");
    end
  end

endmodule
