module dgf_ram_1p_chk #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 en,
    input logic                 we,
    input logic [AddrWidth-1:0] addr
);

  // the wrapper has no reset, so checks start once en is first known
  logic armed = 1'b0;

  always @(posedge clk) begin
    if (!$isunknown(en)) begin
      armed <= 1'b1;
    end
  end

  assert property (@(posedge clk) armed |-> !$isunknown(en))
  else $error("%m: unknown en");

  assert property (@(posedge clk) armed && en |-> !$isunknown({we, addr}))
  else $error("%m: unknown we or addr");

  assert property (@(posedge clk) armed && en |-> 32'(addr) < DEPTH)
  else $error("%m: addr %0d beyond depth %0d", addr, DEPTH);

endmodule
