module tb_dgf_ram #(
    parameter int unsigned SINGLE_DEPTH = 200,
    parameter int unsigned SINGLE_WIDTH = 40,
    parameter int unsigned DUAL_DEPTH = 48,
    parameter int unsigned DUAL_WIDTH = 70,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned SingleAddrWidth = (SINGLE_DEPTH > 1) ? $clog2(SINGLE_DEPTH) : 1;
  localparam int unsigned DualAddrWidth = (DUAL_DEPTH > 1) ? $clog2(DUAL_DEPTH) : 1;

  logic clk = 1'b0;
  int unsigned errors = 0;
  int unsigned checked_single = 0;
  int unsigned checked_dual = 0;
  int unsigned collisions = 0;

  always #5 clk = !clk;

  function automatic logic [255:0] random_bits();
    logic [255:0] value;
    for (int k = 0; k < 8; k++) begin
      value[32*k+:32] = $urandom;
    end
    return value;
  endfunction

  // a small window of addresses makes repeats and collisions common
  function automatic int unsigned random_addr(int unsigned depth, int unsigned base);
    if ($urandom_range(1) == 0) begin
      return (base + $urandom_range(3)) % depth;
    end
    return $urandom_range(depth - 1);
  endfunction

  // single port
  logic en;
  logic we;
  logic [SingleAddrWidth-1:0] addr;
  logic [SINGLE_WIDTH-1:0] wdata;
  logic [SINGLE_WIDTH-1:0] rdata;
  logic [SINGLE_WIDTH-1:0] single_model[SINGLE_DEPTH];
  bit single_written[SINGLE_DEPTH];
  logic [SINGLE_WIDTH-1:0] single_expected;
  bit single_expected_known = 1'b0;

  dgf_ram_1p #(
      .DEPTH(SINGLE_DEPTH),
      .WIDTH(SINGLE_WIDTH)
  ) single_port (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // one read and one write port
  logic read_en;
  logic [DualAddrWidth-1:0] read_addr;
  logic [DUAL_WIDTH-1:0] read_data;
  logic write_en;
  logic [DualAddrWidth-1:0] write_addr;
  logic [DUAL_WIDTH-1:0] write_data;
  logic [DUAL_WIDTH-1:0] dual_model[DUAL_DEPTH];
  bit dual_written[DUAL_DEPTH];
  logic [DUAL_WIDTH-1:0] dual_expected;
  bit dual_expected_known = 1'b0;

  dgf_ram_1r1w #(
      .DEPTH(DUAL_DEPTH),
      .WIDTH(DUAL_WIDTH)
  ) dual_port (
      .clk       (clk),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data)
  );

  initial begin
    int unsigned single_base;
    int unsigned dual_base;

    en         = 1'b0;
    we         = 1'b0;
    addr       = '0;
    wdata      = '0;
    read_en    = 1'b0;
    write_en   = 1'b0;
    read_addr  = '0;
    write_addr = '0;
    write_data = '0;
    @(posedge clk);
    #1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 64 == 0) begin
        single_base = $urandom_range(SINGLE_DEPTH - 1);
        dual_base   = $urandom_range(DUAL_DEPTH - 1);
      end

      en    = ($urandom_range(3) != 0);
      we    = ($urandom_range(1) == 0);
      addr  = SingleAddrWidth'(random_addr(SINGLE_DEPTH, single_base));
      wdata = SINGLE_WIDTH'(random_bits());

      read_en    = ($urandom_range(3) != 0);
      write_en   = ($urandom_range(1) == 0);
      read_addr  = DualAddrWidth'(random_addr(DUAL_DEPTH, dual_base));
      write_addr = DualAddrWidth'(random_addr(DUAL_DEPTH, dual_base));
      write_data = DUAL_WIDTH'(random_bits());
      if (read_en && write_en && read_addr == write_addr) begin
        collisions++;
      end

      @(posedge clk);

      // reference: a read returns the word as it was before this edge
      if (en) begin
        single_expected_known = single_written[addr];
        single_expected = single_model[addr];
        if (we) begin
          single_model[addr]   = wdata;
          single_written[addr] = 1'b1;
        end
      end
      if (read_en) begin
        dual_expected_known = dual_written[read_addr];
        dual_expected = dual_model[read_addr];
      end
      if (write_en) begin
        dual_model[write_addr]   = write_data;
        dual_written[write_addr] = 1'b1;
      end
      #1;

      // outputs hold between reads
      if (single_expected_known) begin
        checked_single++;
        if (rdata !== single_expected) begin
          errors++;
          $error("1p rdata %h, expected %h at %0t", rdata, single_expected, $time);
        end
      end
      if (dual_expected_known) begin
        checked_dual++;
        if (read_data !== dual_expected) begin
          errors++;
          $error("1r1w read_data %h, expected %h at %0t", read_data, dual_expected, $time);
        end
      end
    end

    if (checked_single < CYCLES / 4 || checked_dual < CYCLES / 4 || collisions == 0) begin
      errors++;
      $error("too few checks: %0d single, %0d dual, %0d collisions", checked_single, checked_dual,
             collisions);
    end
    $display("ram %0dx%0d and %0dx%0d: %0d and %0d checks, %0d collisions", SINGLE_DEPTH,
             SINGLE_WIDTH, DUAL_DEPTH, DUAL_WIDTH, checked_single, checked_dual, collisions);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
