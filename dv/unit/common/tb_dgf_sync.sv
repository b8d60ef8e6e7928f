module tb_dgf_sync #(
    parameter int unsigned WIDTH = 3,
    parameter logic [WIDTH-1:0] RESET_VALUE = 3'b101,
    parameter int unsigned CYCLES = 5000
);

  logic clk = 1'b0;
  logic rst_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;
  logic [WIDTH-1:0] history[2];
  int unsigned errors = 0;
  int unsigned changes = 0;

  always #5 clk = !clk;

  dgf_sync #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q)
  );

  initial begin
    rst_n = 1'b0;
    d     = '0;
    @(posedge clk);
    #1;
    if (q !== RESET_VALUE) begin
      errors++;
      $error("q is %h in reset, expected %h", q, RESET_VALUE);
    end
    rst_n   = 1'b1;
    history = '{RESET_VALUE, RESET_VALUE};

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      d = WIDTH'($urandom);
      @(posedge clk);
      #1;
      if (q != history[1]) begin
        changes++;
      end
      history[1] = history[0];
      history[0] = d;
      if (q !== history[1]) begin
        errors++;
        $error("q is %h, expected %h at %0t", q, history[1], $time);
      end

      // a reset loads both stages with the reset value
      if (cycle % 1001 == 1000) begin
        rst_n = 1'b0;
        @(posedge clk);
        #1 rst_n = 1'b1;
        history = '{RESET_VALUE, RESET_VALUE};
        if (q !== RESET_VALUE) begin
          errors++;
          $error("q is %h after reset, expected %h", q, RESET_VALUE);
        end
      end
    end

    if (changes < CYCLES / 2) begin
      errors++;
      $error("q changed only %0d times", changes);
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
