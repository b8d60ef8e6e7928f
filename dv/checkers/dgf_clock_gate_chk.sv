module dgf_clock_gate_chk (
    input logic clk,
    input logic enable,
    input logic test_enable
);

  // the gate has no reset, so checks start once the enables are first known
  logic armed = 1'b0;

  always @(negedge clk) begin
    if (!$isunknown({enable, test_enable})) begin
      armed <= 1'b1;
    end
  end

  assert property (@(negedge clk) armed |-> !$isunknown({enable, test_enable}))
  else $error("%m: unknown enable while the latch is open");

endmodule
