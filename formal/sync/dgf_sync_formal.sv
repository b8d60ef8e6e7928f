module dgf_sync_formal #(
    parameter int unsigned WIDTH = 3,
    parameter logic [WIDTH-1:0] RESET_VALUE = 3'b101
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] d
);

  logic [WIDTH-1:0] q;

  dgf_sync #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (d),
      .q    (q)
  );

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // the last two inputs and resets
  logic [WIDTH-1:0] d_1;
  logic [WIDTH-1:0] d_2;
  logic             reset_1;
  logic             reset_2;

  always_ff @(posedge clk) begin
    d_1     <= d;
    d_2     <= d_1;
    reset_1 <= !rst_n;
    reset_2 <= reset_1;
  end

  always_comb begin
    if (started) begin
      if (reset_1) begin
        assert (q == RESET_VALUE);
      end else if (reset_2) begin
        assert (q == RESET_VALUE);
      end else begin
        assert (q == d_2);
      end
    end
  end

endmodule
