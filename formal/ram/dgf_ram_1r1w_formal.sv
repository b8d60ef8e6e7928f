module dgf_ram_1r1w_formal #(
    parameter int unsigned DEPTH = 6,
    parameter int unsigned WIDTH = 4,
    localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic                 clk,
    input logic                 read_en,
    input logic [AddrWidth-1:0] read_addr,
    input logic                 write_en,
    input logic [AddrWidth-1:0] write_addr,
    input logic [    WIDTH-1:0] write_data,
    input logic [AddrWidth-1:0] watch_addr
);

  logic [WIDTH-1:0] read_data;

  dgf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk       (clk),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data)
  );

  // one watched word, chosen by the solver and held
  logic                 started = 1'b0;
  logic [AddrWidth-1:0] watched;
  logic                 known = 1'b0;
  logic [    WIDTH-1:0] word;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!started) begin
      watched <= watch_addr;
    end
  end

  always_comb begin
    assume (int'(watch_addr) < DEPTH);
    if (started) begin
      assume (watch_addr == watched);
    end
    assume (!read_en || int'(read_addr) < DEPTH);
    assume (!write_en || int'(write_addr) < DEPTH);
  end

  always_ff @(posedge clk) begin
    if (write_en && write_addr == watch_addr) begin
      known <= 1'b1;
      word  <= write_data;
    end
  end

  // a read returns the word before any write of the same cycle, and holds until the next read
  logic             checking = 1'b0;
  logic             holding = 1'b0;
  logic [WIDTH-1:0] expected;
  logic [WIDTH-1:0] held;

  always_ff @(posedge clk) begin
    checking <= read_en && read_addr == watch_addr && known;
    expected <= word;
    holding  <= started && !read_en;
    held     <= read_data;
  end

  always_comb begin
    if (checking) begin
      assert (read_data == expected);
    end
    if (holding) begin
      assert (read_data == held);
    end
  end

endmodule
