module dgf_fifo #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  push_valid,
    output logic                  push_ready,
    input  logic [     WIDTH-1:0] push_data,
    output logic                  pop_valid,
    input  logic                  pop_ready,
    output logic [     WIDTH-1:0] pop_data,
    output logic [CountWidth-1:0] count,
    output logic                  full,
    output logic                  empty
);

  localparam int unsigned IndexWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [IndexWidth-1:0] write_index;
  logic [IndexWidth-1:0] read_index;
  logic push;
  logic pop;

  // ready depends on the count alone, so no path runs from pop_ready to push_ready
  assign full       = (count == FullCount);
  assign empty      = (count == '0);
  assign push_ready = !full;
  assign pop_valid  = !empty;
  assign pop_data   = entries[read_index];
  assign push       = push_valid && push_ready;
  assign pop        = pop_valid && pop_ready;

  // storage
  always_ff @(posedge clk) begin
    if (push) begin
      entries[write_index] <= push_data;
    end
  end

  // pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_index <= '0;
      read_index  <= '0;
      count       <= '0;
    end else begin
      if (push) begin
        write_index <= (write_index == LastIndex) ? '0 : write_index + 1'b1;
      end
      if (pop) begin
        read_index <= (read_index == LastIndex) ? '0 : read_index + 1'b1;
      end
      if (push && !pop) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

endmodule
