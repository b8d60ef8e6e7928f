module dgf_fifo_formal #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 4,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic [WIDTH-1:0] push_data,
    input logic             pop_ready,
    input logic             track
);

  logic                  push_ready;
  logic                  pop_valid;
  logic [     WIDTH-1:0] pop_data;
  logic [CountWidth-1:0] count;
  logic                  full;
  logic                  empty;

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

  logic started = 1'b0;
  logic push;
  logic pop;

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // reset in the first cycle
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // reference occupancy
  logic [CountWidth:0] occupancy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupancy <= '0;
    end else begin
      occupancy <= occupancy + (CountWidth + 1)'(push) - (CountWidth + 1)'(pop);
    end
  end

  // one tracked item, chosen by the solver, and the number of items ahead of it
  logic                tracked;
  logic [   WIDTH-1:0] tracked_data;
  logic [CountWidth:0] ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= 1'b0;
      ahead   <= '0;
    end else if (!tracked && push && track) begin
      tracked      <= 1'b1;
      tracked_data <= push_data;
      ahead        <= occupancy - (CountWidth + 1)'(pop);
    end else if (tracked && pop) begin
      if (ahead == '0) begin
        tracked <= 1'b0;
      end else begin
        ahead <= ahead - 1'b1;
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // count and flags
      assert ((CountWidth + 1)'(count) == occupancy);
      assert (full == ((CountWidth + 1)'(count) == (CountWidth + 1)'(DEPTH)));
      assert (empty == (count == '0));
      assert (push_ready == !full);
      assert (pop_valid == !empty);

      // the tracked item leaves exactly when its turn comes, unchanged
      if (tracked) begin
        assert (ahead < occupancy);
      end
      if (tracked && pop && ahead == '0) begin
        assert (pop_data == tracked_data);
      end
    end
  end

endmodule
