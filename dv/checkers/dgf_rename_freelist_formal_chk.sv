module dgf_rename_freelist_formal_chk #(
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

    input logic                               ready,
    input logic [       Ports-1:0][WIDTH-1:0] head_reg,
    input logic [  CountWidth-1:0]            count,
    input logic [PointerWidth-1:0]            head,

    input logic       pop_valid,
    input logic [2:0] pop_count,

    input logic [Ports-1:0]            push_valid,
    input logic [Ports-1:0][WIDTH-1:0] push_reg,

    input logic [2:0] commit_count,

    input logic                    restore_checkpoint,
    input logic [PointerWidth-1:0] restore_head,
    input logic                    restore_committed
);

  localparam int unsigned Registers = 2 ** WIDTH;
  localparam int unsigned Span = 2 * SLOTS;
  localparam int unsigned InitialRows = INITIAL / 4;

  typedef enum logic [1:0] {
    ABSENT,
    FREE,
    SPECULATIVE,
    OWNED
  } owner_e;

  // pointers as places in a ring of twice the slots, wrap bit on top
  function automatic int unsigned position(logic [PointerWidth-1:0] pointer);
    return (pointer[PointerWidth-1] ? SLOTS : 0) + int'(pointer[IndexWidth-1:0]);
  endfunction

  function automatic int unsigned distance(logic [PointerWidth-1:0] from,
                                           logic [PointerWidth-1:0] to);
    return (position(to) + Span - position(from)) % Span;
  endfunction

  function automatic logic [PointerWidth-1:0] step(logic [PointerWidth-1:0] pointer,
                                                   int unsigned amount);
    int unsigned place;
    place = (position(pointer) + amount) % Span;
    return (place >= SLOTS) ? {1'b1, IndexWidth'(place - SLOTS)} : {1'b0, IndexWidth'(place)};
  endfunction

  // reference owner of every register and the register allocated at every slot
  owner_e owner[Registers];
  int unsigned allocated[SLOTS];
  logic [PointerWidth-1:0] model_head;
  logic [PointerWidth-1:0] model_committed;
  int unsigned since_reset;

  owner_e committed_owner[Registers];
  logic [PointerWidth-1:0] committed_next;
  int unsigned in_flight;
  int unsigned free_registers;
  logic taking;
  logic pops_free;
  logic pushes_owned;
  logic restore_inside;

  assign taking = pop_valid && !restore_committed && !restore_checkpoint;

  always_comb begin
    in_flight       = distance(model_committed, model_head);
    committed_next  = step(model_committed, int'(commit_count));
    committed_owner = owner;
    for (int offset = 0; offset < int'(commit_count) && offset < SLOTS; offset++) begin
      committed_owner[allocated[(int'(model_committed[IndexWidth-1:0])+offset)%SLOTS]] = OWNED;
    end

    free_registers = 0;
    for (int r = 0; r < Registers; r++) begin
      free_registers += int'(owner[r] == FREE);
    end

    // every popped register is free, and none twice
    pops_free = 1'b1;
    for (int port = 0; port < Ports; port++) begin
      if (port < int'(pop_count)) begin
        pops_free &= (owner[head_reg[port]] == FREE);
        for (int other = port + 1; other < Ports; other++) begin
          pops_free &= !(other < int'(pop_count) && head_reg[other] == head_reg[port]);
        end
      end
    end

    // rename frees only registers that the committed state owns, each once
    pushes_owned = 1'b1;
    for (int port = 0; port < Ports; port++) begin
      if (push_valid[port]) begin
        pushes_owned &= (committed_owner[push_reg[port]] == OWNED);
        for (int other = port + 1; other < Ports; other++) begin
          pushes_owned &= !(push_valid[other] && push_reg[other] == push_reg[port]);
        end
      end
    end

    restore_inside = int'(restore_head[IndexWidth-1:0]) < SLOTS &&
        distance(committed_next, restore_head) <= distance(committed_next, model_head);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < Registers; r++) begin
        if (r >= FIRST + INITIAL) begin
          owner[r] <= ABSENT;
        end else if (r < FIRST) begin
          owner[r] <= OWNED;
        end else begin
          owner[r] <= FREE;
        end
      end
      model_head      <= '0;
      model_committed <= '0;
      since_reset     <= 0;
    end else begin
      owner_e next[Registers];
      next = committed_owner;
      for (int port = 0; port < Ports; port++) begin
        if (push_valid[port]) begin
          next[push_reg[port]] = FREE;
        end
      end
      if (restore_committed || restore_checkpoint) begin
        logic [PointerWidth-1:0] target;
        target = restore_committed ? committed_next : restore_head;
        for (int offset = 0; offset < distance(target, model_head); offset++) begin
          next[allocated[(int'(target[IndexWidth-1:0])+offset)%SLOTS]] = FREE;
        end
        model_head <= target;
      end else if (pop_valid) begin
        for (int port = 0; port < int'(pop_count) && port < Ports; port++) begin
          allocated[(int'(model_head[IndexWidth-1:0])+port)%SLOTS] <= int'(head_reg[port]);
          next[head_reg[port]] = SPECULATIVE;
        end
        model_head <= step(model_head, int'(pop_count));
      end
      owner           <= next;
      model_committed <= committed_next;
      if (since_reset <= InitialRows) begin
        since_reset <= since_reset + 1;
      end
    end
  end

  // reset walk
  assert property (@(posedge clk) disable iff (!rst_n) since_reset >= InitialRows |-> ready)
  else $error("%m: reset walk still running %0d cycles after reset", since_reset);

  assert property (@(posedge clk) disable iff (!rst_n)
      !ready |-> !pop_valid && push_valid == '0 && commit_count == '0 && !restore_checkpoint)
  else $error("%m: free list used during its reset walk");

  // ownership
  assert property (@(posedge clk) disable iff (!rst_n) taking |-> pops_free)
  else $error("%m: popped a register that is not free, or one twice");

  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == free_registers)
  else $error("%m: count %0d, but %0d registers are free", count, free_registers);

  assert property (@(posedge clk) disable iff (!rst_n) head == model_head)
  else $error("%m: head %h, expected %h", head, model_head);

  // what rename promises the free list
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid |-> pop_count <= 3'(Ports) && 32'(pop_count) <= 32'(count) &&
      !restore_committed && !restore_checkpoint)
  else $error("%m: pop of %0d with %0d free, or in a recovery cycle", pop_count, count);

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_count <= 3'(Ports) && int'(commit_count) <= in_flight)
  else $error("%m: %0d commits with %0d allocations in flight", commit_count, in_flight);

  assert property (@(posedge clk) disable iff (!rst_n) pushes_owned)
  else $error("%m: freed a register that the committed state does not own, or one twice");

  assert property (@(posedge clk) disable iff (!rst_n)
      restore_checkpoint && !restore_committed |-> restore_inside)
  else $error("%m: checkpoint head %h outside the allocations in flight", restore_head);

endmodule

bind dgf_rename_freelist dgf_rename_freelist_formal_chk #(
    .SLOTS  (SLOTS),
    .INITIAL(INITIAL),
    .FIRST  (FIRST),
    .WIDTH  (WIDTH)
) freelist_formal_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .ready             (ready),
    .head_reg          (head_reg),
    .count             (count),
    .head              (head),
    .pop_valid         (pop_valid),
    .pop_count         (pop_count),
    .push_valid        (push_valid),
    .push_reg          (push_reg),
    .commit_count      (commit_count),
    .restore_checkpoint(restore_checkpoint),
    .restore_head      (restore_head),
    .restore_committed (restore_committed)
);
