module dgf_l2_fill_chk
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                    queue_push,
    input logic                                    queue_full,
    input logic                                    start_valid,
    input logic [         3:0]                     queue_mshr,
    input logic [L2_MSHRS-1:0]                     held,
    input logic [L2_MSHRS-1:0]                     owed,
    input logic [L2_MSHRS-1:0][BEATS_PER_LINE-1:0] unwritten,
    input logic [L2_MSHRS-1:0]                     release_mshr,
    input logic                                    bank_write,
    input logic                                    banks_busy,
    input logic                                    cancel_valid,
    input logic [         3:0]                     cancel_mshr
);

  // the answer queue holds at most one entry for each miss register
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full)
  else $error("%m: line queue pushed while full");

  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid |-> held[queue_mshr] && owed[queue_mshr])
  else $error("%m: answer job for a line that is not held or not owed");

  assert property (@(posedge clk) disable iff (!rst_n) bank_write |-> !banks_busy)
  else $error("%m: fill beat written while the pipe uses the banks");

  // a write-back can only follow the answer of its line
  assert property (@(posedge clk) disable iff (!rst_n) cancel_valid |-> !owed[cancel_mshr])
  else $error("%m: write-back replaced a fill that was not yet answered");

  for (genvar m = 0; m < L2_MSHRS; m++) begin : g_mshr
    assert property (@(posedge clk) disable iff (!rst_n)
        release_mshr[m] |-> !owed[m] && (unwritten[m] == '0))
    else $error("%m: miss register %0d released before its fill was answered and written", m);

    assert property (@(posedge clk) disable iff (!rst_n) $rose(owed[m]) |-> ##[1:1000] !owed[m])
    else $error("%m: fill of miss register %0d not answered within 1000 cycles", m);
  end

endmodule
