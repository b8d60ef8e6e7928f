module dgf_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 read_en,
    input logic [AddrWidth-1:0] read_addr,
    input logic                 write_en,
    input logic [AddrWidth-1:0] write_addr
);

  // the wrapper has no reset, so checks start once both enables are first known
  logic armed = 1'b0;

  always @(posedge clk) begin
    if (!$isunknown({read_en, write_en})) begin
      armed <= 1'b1;
    end
  end

  assert property (@(posedge clk) armed |-> !$isunknown({read_en, write_en}))
  else $error("%m: unknown read_en or write_en");

  assert property (@(posedge clk) armed && read_en |-> !$isunknown(read_addr))
  else $error("%m: unknown read_addr");

  assert property (@(posedge clk) armed && write_en |-> !$isunknown(write_addr))
  else $error("%m: unknown write_addr");

  assert property (@(posedge clk) armed && read_en |-> 32'(read_addr) < DEPTH)
  else $error("%m: read_addr %0d beyond depth %0d", read_addr, DEPTH);

  assert property (@(posedge clk) armed && write_en |-> 32'(write_addr) < DEPTH)
  else $error("%m: write_addr %0d beyond depth %0d", write_addr, DEPTH);

endmodule
