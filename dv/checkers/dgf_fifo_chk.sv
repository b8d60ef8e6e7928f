module dgf_fifo_chk #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic                  push_ready,
    input logic [     WIDTH-1:0] push_data,
    input logic                  pop_valid,
    input logic                  pop_ready,
    input logic [     WIDTH-1:0] pop_data,
    input logic [CountWidth-1:0] count,
    input logic                  full,
    input logic                  empty
);

  logic push;
  logic pop;
  logic [WIDTH-1:0] expected[$];

  assign push = push_valid && push_ready;
  assign pop  = pop_valid && pop_ready;

  // handshakes
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({push_valid, pop_ready}))
  else $error("%m: unknown push_valid or pop_ready");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> !full)
  else $error("%m: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("%m: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) push |-> !$isunknown(push_data))
  else $error("%m: unknown push_data");

  // count and flags
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(DEPTH))
  else $error("%m: count %0d above depth %0d", count, DEPTH);

  assert property (@(posedge clk) disable iff (!rst_n)
      (full == (count == CountWidth'(DEPTH))) && (empty == (count == '0)))
  else $error("%m: flags disagree with count %0d", count);

  assert property (@(posedge clk) disable iff (!rst_n) pop_valid == !empty)
  else $error("%m: pop_valid disagrees with empty");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> count == $past(
      count
  ) + CountWidth'($past(
      push
  )) - CountWidth'($past(
      pop
  )))
  else $error("%m: count moved by other than push minus pop");

  // order and contents
  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop) begin
        if (expected.size() == 0) begin
          $error("%m: pop with no entry pushed");
        end else begin
          assert (pop_data == expected[0])
          else $error("%m: popped %h, expected %h", pop_data, expected[0]);
          void'(expected.pop_front());
        end
      end
      if (push) begin
        expected.push_back(push_data);
      end
    end
  end

endmodule
