module dgf_ram_1r1w_formal_chk #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 read_en,
    input logic [AddrWidth-1:0] read_addr,
    input logic [    WIDTH-1:0] read_data,
    input logic                 write_en,
    input logic [AddrWidth-1:0] write_addr,
    input logic [    WIDTH-1:0] write_data
);

  // shadow of every word written so far
  logic [WIDTH-1:0] shadow[DEPTH];
  bit written[DEPTH];
  bit expected_known;
  logic [WIDTH-1:0] expected;

  // the shadow is read before this edge's write lands, as the array must be
  always @(posedge clk) begin
    if (read_en === 1'b1 && 32'(read_addr) < DEPTH) begin
      expected_known <= written[read_addr];
      expected       <= shadow[read_addr];
    end else if (read_en === 1'b1) begin
      expected_known <= 1'b0;
    end
    if (write_en === 1'b1 && 32'(write_addr) < DEPTH) begin
      shadow[write_addr]  <= write_data;
      written[write_addr] <= 1'b1;
    end
  end

  // a read returns the word before a write of the same cycle, and holds until the next read
  assert property (@(posedge clk) expected_known |-> read_data == expected)
  else
    $error("%m: read %h, expected the word before any write of its cycle, %h", read_data, expected);

  assert property (@(posedge clk) expected_known && read_en === 1'b0 |=> read_data == expected)
  else $error("%m: read data changed with no read");

endmodule

bind dgf_ram_1r1w dgf_ram_1r1w_formal_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) ram_formal_checker (
    .clk       (clk),
    .read_en   (read_en),
    .read_addr (read_addr),
    .read_data (read_data),
    .write_en  (write_en),
    .write_addr(write_addr),
    .write_data(write_data)
);
