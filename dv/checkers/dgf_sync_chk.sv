module dgf_sync_chk #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] d,
    input logic [WIDTH-1:0] q
);

  assert property (@(posedge clk) $past(!rst_n) |-> q == RESET_VALUE)
  else $error("%m: q is %h after reset, expected %h", q, RESET_VALUE);

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, 1
  ) && $past(
      rst_n, 2
  ) |-> q == $past(
      d, 2
  ))
  else $error("%m: q is %h, expected d of two cycles before, %h", q, $past(d, 2));

endmodule
