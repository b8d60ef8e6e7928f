module dgf_rename_freelist #(
    parameter int unsigned SLOTS = 144,
    parameter int unsigned INITIAL = 112,
    parameter int unsigned FIRST = 32,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned Ports = 4,
    localparam int unsigned IndexWidth = $clog2(SLOTS),
    localparam int unsigned PointerWidth = IndexWidth + 1,
    localparam int unsigned CountWidth = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // reset walk done
    output logic ready,

    // the next registers to allocate, oldest first
    output logic [       Ports-1:0][WIDTH-1:0] head_reg,
    output logic [  CountWidth-1:0]            count,
    output logic [PointerWidth-1:0]            head,

    input logic       pop_valid,
    input logic [2:0] pop_count,

    // freed registers from commit, any subset of the slots
    input logic [Ports-1:0]            push_valid,
    input logic [Ports-1:0][WIDTH-1:0] push_reg,

    // committed allocations advance the committed head
    input logic [2:0] commit_count,

    // recovery
    input logic                    restore_checkpoint,
    input logic [PointerWidth-1:0] restore_head,
    input logic                    restore_committed
);

  localparam int unsigned Banks = 4;
  localparam int unsigned Rows = SLOTS / Banks;
  localparam int unsigned RowWidth = $clog2(Rows);
  localparam int unsigned InitialRows = INITIAL / Banks;
  localparam int unsigned WalkWidth = $clog2(InitialRows + 1);
  localparam logic [IndexWidth-1:0] LastIndex = IndexWidth'(SLOTS - 1);
  localparam logic [PointerWidth-1:0] ResetTail =
      (INITIAL == SLOTS) ? {1'b1, IndexWidth'(0)} : {1'b0, IndexWidth'(INITIAL)};

  typedef struct packed {
    logic                  wrap;
    logic [IndexWidth-1:0] index;
  } pointer_t;

  logic [WIDTH-1:0] entries[Rows][Banks];
  pointer_t head_q;
  pointer_t head_next;
  pointer_t tail_q;
  pointer_t tail_next;
  pointer_t committed_q;
  pointer_t committed_next;
  logic [CountWidth-1:0] count_q;
  logic [WalkWidth-1:0] walk_q;
  logic walking;

  logic [1:0] head_bank;
  logic [RowWidth-1:0] head_row;
  logic [RowWidth-1:0] head_row_after;
  logic [Banks-1:0][WIDTH-1:0] bank_read;

  logic [2:0] push_count;
  logic [Ports-1:0][WIDTH-1:0] push_packed;
  logic [1:0] tail_bank;
  logic [RowWidth-1:0] tail_row;
  logic [RowWidth-1:0] tail_row_after;
  logic [Banks-1:0] bank_write;
  logic [Banks-1:0][RowWidth-1:0] bank_write_row;
  logic [Banks-1:0][WIDTH-1:0] bank_write_data;

  function automatic pointer_t advance(pointer_t pointer, logic [2:0] amount);
    logic [IndexWidth:0] sum;
    pointer_t result;
    sum = {1'b0, pointer.index} + (IndexWidth + 1)'(amount);
    if (sum > {1'b0, LastIndex}) begin
      result.index = IndexWidth'(sum - (IndexWidth + 1)'(SLOTS));
      result.wrap  = !pointer.wrap;
    end else begin
      result.index = sum[IndexWidth-1:0];
      result.wrap  = pointer.wrap;
    end
    return result;
  endfunction

  function automatic logic [CountWidth-1:0] distance(pointer_t from, pointer_t to);
    logic [CountWidth-1:0] difference;
    if (from.wrap == to.wrap) begin
      difference = CountWidth'(to.index) - CountWidth'(from.index);
    end else begin
      difference = CountWidth'(to.index) + CountWidth'(SLOTS) - CountWidth'(from.index);
    end
    return difference;
  endfunction

  function automatic logic [RowWidth-1:0] next_row(logic [RowWidth-1:0] row);
    return (row == RowWidth'(Rows - 1)) ? '0 : row + 1'b1;
  endfunction

  assign walking        = (walk_q != WalkWidth'(InitialRows));
  assign ready          = !walking;
  assign count          = count_q;
  assign head           = head_q;

  // read the four oldest entries, one from each bank
  assign head_bank      = head_q.index[1:0];
  assign head_row       = head_q.index[IndexWidth-1:2];
  assign head_row_after = next_row(head_row);

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      bank_read[bank] = entries[(2'(bank)>=head_bank)?head_row : head_row_after][bank];
    end
    for (int port = 0; port < Ports; port++) begin
      head_reg[port] = bank_read[head_bank+2'(port)];
    end
  end

  // pack the freed registers in slot order
  always_comb begin
    push_count  = '0;
    push_packed = '0;
    for (int port = 0; port < Ports; port++) begin
      if (push_valid[port]) begin
        push_packed[push_count[1:0]] = push_reg[port];
        push_count = push_count + 1'b1;
      end
    end
  end

  // bank writes at the tail, or the reset walk
  assign tail_bank      = tail_q.index[1:0];
  assign tail_row       = tail_q.index[IndexWidth-1:2];
  assign tail_row_after = next_row(tail_row);

  always_comb begin
    for (int bank = 0; bank < Banks; bank++) begin
      logic [1:0] item;
      item = 2'(bank) - tail_bank;
      if (walking) begin
        bank_write[bank]      = 1'b1;
        bank_write_row[bank]  = RowWidth'(walk_q);
        bank_write_data[bank] = WIDTH'(FIRST + bank) + WIDTH'({walk_q, 2'b00});
      end else begin
        bank_write[bank]      = ({1'b0, item} < push_count);
        bank_write_row[bank]  = (2'(bank) >= tail_bank) ? tail_row : tail_row_after;
        bank_write_data[bank] = push_packed[item];
      end
    end
  end

  // each entry has its own clock gate, so it needs no hold path
  for (genvar row = 0; row < Rows; row++) begin : g_row
    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      logic entry_clk;
      logic [WIDTH-1:0] entry;

      dgf_clock_gate gate (
          .clk        (clk),
          .enable     (bank_write[bank] && bank_write_row[bank] == RowWidth'(row)),
          .test_enable(1'b0),
          .gated_clk  (entry_clk)
      );

      always_ff @(posedge entry_clk) begin
        entry <= bank_write_data[bank];
      end

      assign entries[row][bank] = entry;
    end
  end

  // pointers
  always_comb begin
    committed_next = advance(committed_q, commit_count);
    tail_next      = walking ? tail_q : advance(tail_q, push_count);
    if (restore_committed) begin
      head_next = committed_next;
    end else if (restore_checkpoint) begin
      head_next = restore_head;
    end else if (pop_valid) begin
      head_next = advance(head_q, pop_count);
    end else begin
      head_next = head_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q      <= '0;
      tail_q      <= ResetTail;
      committed_q <= '0;
      count_q     <= CountWidth'(INITIAL);
      walk_q      <= '0;
    end else begin
      head_q      <= head_next;
      tail_q      <= tail_next;
      committed_q <= committed_next;
      count_q     <= distance(head_next, tail_next);
      if (walking) begin
        walk_q <= walk_q + 1'b1;
      end
    end
  end

endmodule
