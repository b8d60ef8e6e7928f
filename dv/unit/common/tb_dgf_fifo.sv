module tb_dgf_fifo #(
    parameter int unsigned DEPTH  = 5,
    parameter int unsigned WIDTH  = 16,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned CountWidth = $clog2(DEPTH + 1);

  logic clk = 1'b0;
  logic rst_n;
  logic push_valid;
  logic push_ready;
  logic [WIDTH-1:0] push_data;
  logic pop_valid;
  logic pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [CountWidth-1:0] count;
  logic full;
  logic empty;

  logic [WIDTH-1:0] expected[$];
  int unsigned errors = 0;
  int unsigned pushes = 0;
  int unsigned pops = 0;
  int unsigned full_cycles = 0;
  int unsigned resets_in_traffic = 0;
  int unsigned push_percent;
  int unsigned pop_percent;

  always #5 clk = !clk;

  dgf_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_data (push_data),
      .pop_valid (pop_valid),
      .pop_ready (pop_ready),
      .pop_data  (pop_data),
      .count     (count),
      .full      (full),
      .empty     (empty)
  );

  task automatic check(string what, logic [63:0] actual, logic [63:0] wanted);
    if (actual !== wanted) begin
      errors++;
      $error("%s is %h, expected %h at %0t", what, actual, wanted, $time);
    end
  endtask

  // drive new stimulus after each edge
  task automatic drive();
    push_valid = ($urandom_range(99) < push_percent);
    push_data  = WIDTH'({$urandom, $urandom});
    pop_ready  = ($urandom_range(99) < pop_percent);
  endtask

  initial begin
    rst_n      = 1'b0;
    push_valid = 1'b0;
    pop_ready  = 1'b0;
    push_data  = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // phases fill, drain and balance the queue
      if (cycle % 500 == 0) begin
        push_percent = $urandom_range(100, 10);
        pop_percent  = $urandom_range(100, 10);
      end
      drive();
      #1;

      // outputs against the reference queue
      check("count", 64'(count), 64'(expected.size()));
      check("empty", 64'(empty), 64'(expected.size() == 0));
      check("full", 64'(full), 64'(expected.size() == DEPTH));
      check("push_ready", 64'(push_ready), 64'(expected.size() < DEPTH));
      check("pop_valid", 64'(pop_valid), 64'(expected.size() > 0));
      if (pop_valid && expected.size() > 0) begin
        check("pop_data", 64'(pop_data), 64'(expected[0]));
      end
      if (full) begin
        full_cycles++;
      end

      @(posedge clk);
      if (pop_valid && pop_ready) begin
        void'(expected.pop_front());
        pops++;
      end
      if (push_valid && push_ready) begin
        expected.push_back(push_data);
        pushes++;
      end
      #1;

      // reset in mid-traffic, then a push in the first cycle after it
      if (cycle % 3001 == 3000) begin
        rst_n = 1'b0;
        drive();
        @(posedge clk);
        #1 rst_n = 1'b1;
        expected.delete();
        resets_in_traffic++;
        check("count after reset", 64'(count), 64'(0));
        check("empty after reset", 64'(empty), 64'(1));
      end
    end

    // the run must have exercised the queue
    if (pushes < CYCLES / 10 || pops < CYCLES / 10 || full_cycles == 0 || resets_in_traffic == 0) begin
      errors++;
      $error("too little traffic: %0d pushes, %0d pops, %0d full cycles, %0d resets", pushes, pops,
             full_cycles, resets_in_traffic);
    end
    $display("fifo depth %0d: %0d pushes, %0d pops, %0d full cycles, %0d resets", DEPTH, pushes,
             pops, full_cycles, resets_in_traffic);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
