module dgf_sync_formal_chk #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] q
);

  // the first stage is reset too, so the reset value lasts a second cycle
  assert property (@(posedge clk) $past(
      rst_n === 1'b0, 2
  ) && $past(
      rst_n === 1'b1
  ) |-> q == RESET_VALUE)
  else $error("%m: q is %h in the second cycle after reset, expected %h", q, RESET_VALUE);

endmodule

bind dgf_sync dgf_sync_formal_chk #(
    .WIDTH      (WIDTH),
    .RESET_VALUE(RESET_VALUE)
) sync_formal_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .q    (q)
);
