module dgf_rename_freelist_formal #(
    parameter int unsigned SLOTS = 12,
    parameter int unsigned INITIAL = 8,
    parameter int unsigned FIRST = 4,
    parameter int unsigned WIDTH = 4,
    // registers below LOWEST never circulate, and MAPPED stay owned by the committed maps
    parameter int unsigned LOWEST = 1,
    parameter int unsigned MAPPED = 0,
    localparam int unsigned Ports = 4,
    localparam int unsigned IndexWidth = $clog2(SLOTS),
    localparam int unsigned PointerWidth = IndexWidth + 1,
    localparam int unsigned CountWidth = $clog2(SLOTS + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        pop_valid,
    input logic [      2:0]            pop_count,
    input logic [Ports-1:0]            push_valid,
    input logic [Ports-1:0][WIDTH-1:0] push_reg,
    input logic [      2:0]            commit_count,
    input logic                        restore_checkpoint,
    input logic [      2:0]            restore_back,
    input logic                        restore_committed,
    input logic [WIDTH-1:0]            watch_reg
);

  localparam int unsigned Span = 2 * SLOTS;
  localparam int unsigned InitialRows = INITIAL / 4;
  localparam int unsigned Universe = FIRST + INITIAL - LOWEST;
  localparam int unsigned PlaceWidth = $clog2(2 * Span);
  localparam int unsigned TallyWidth = $clog2(Universe + 8);

  typedef logic [PointerWidth-1:0] pointer_t;
  typedef logic [PlaceWidth-1:0] place_t;
  typedef logic [TallyWidth-1:0] tally_t;

  typedef enum logic [1:0] {
    ABSENT,
    FREE,
    SPECULATIVE,
    OWNED
  } owner_e;

  logic                                 ready;
  logic     [     Ports-1:0][WIDTH-1:0] head_reg;
  logic     [CountWidth-1:0]            count;
  pointer_t                             head;
  pointer_t                             restore_head;

  dgf_rename_freelist #(
      .SLOTS  (SLOTS),
      .INITIAL(INITIAL),
      .FIRST  (FIRST),
      .WIDTH  (WIDTH)
  ) dut (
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

  // pointers as places in a ring of twice the slots, wrap bit on top
  function automatic place_t position(pointer_t pointer);
    return (pointer[PointerWidth-1] ? place_t'(SLOTS) : '0) + place_t'(pointer[IndexWidth-1:0]);
  endfunction

  function automatic place_t distance(pointer_t from, pointer_t to);
    return (position(to) >= position(from)) ? position(to) - position(from) :
        position(to) + place_t'(Span) - position(from);
  endfunction

  function automatic pointer_t step(pointer_t pointer, place_t amount);
    place_t place;
    place = position(pointer) + amount;
    if (place >= place_t'(Span)) begin
      place = place - place_t'(Span);
    end
    return (place >= place_t'(SLOTS)) ? {1'b1, IndexWidth'(place - place_t'(SLOTS))} :
        {1'b0, IndexWidth'(place)};
  endfunction

  function automatic pointer_t retreat(pointer_t pointer, place_t amount);
    return step(pointer, place_t'(Span) - amount);
  endfunction

  // reset in the first cycle, and one register watched throughout, chosen by the solver
  logic started = 1'b0;
  logic reset_done = 1'b0;
  logic [WIDTH-1:0] watched;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!started) begin
      watched <= watch_reg;
    end
    if (!rst_n) begin
      reset_done <= 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end else begin
      assume (watch_reg == watched);
    end
  end

  // reference pointers and counts
  pointer_t model_head;
  tally_t in_flight;
  tally_t free_count;
  tally_t owned_count;

  // reference state of the watched register: free with a number of entries ahead of it,
  // allocated with a number of older allocations in flight, or owned by the committed state
  owner_e state;
  tally_t ahead;
  tally_t age;

  logic [2:0] push_count;
  logic [2:0] pushed_before;
  logic watched_pushed;
  logic recover;
  tally_t remaining;
  tally_t undone;
  tally_t popped;
  pointer_t head_next;
  owner_e state_committed;
  tally_t age_committed;
  owner_e state_next;
  tally_t ahead_next;
  tally_t age_next;
  tally_t in_flight_next;
  tally_t free_next;
  tally_t owned_next;
  logic taking;

  assign taking       = pop_valid && !restore_committed && !restore_checkpoint;
  assign restore_head = retreat(model_head, place_t'(restore_back));

  always_comb begin
    push_count     = '0;
    pushed_before  = '0;
    watched_pushed = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      if (push_valid[port]) begin
        if (push_reg[port] == watch_reg) begin
          watched_pushed = 1'b1;
          pushed_before  = push_count;
        end
        push_count = push_count + 1'b1;
      end
    end

    recover = restore_committed || restore_checkpoint;
    remaining = in_flight - tally_t'(commit_count);
    undone = restore_committed ? remaining : (restore_checkpoint ? tally_t'(restore_back) : '0);
    popped = taking ? tally_t'(pop_count) : '0;
    in_flight_next = remaining - undone + popped;
    free_next = free_count + undone + tally_t'(push_count) - popped;
    owned_next = owned_count + tally_t'(commit_count) - tally_t'(push_count);
    head_next = recover ? retreat(model_head, place_t'(undone)) :
        step(model_head, place_t'(popped));

    state_committed = state;
    age_committed = age - tally_t'(commit_count);
    if (state == SPECULATIVE && age < tally_t'(commit_count)) begin
      state_committed = OWNED;
    end

    state_next = state_committed;
    ahead_next = ahead;
    age_next   = age_committed;
    if (watched_pushed) begin
      state_next = FREE;
      ahead_next = free_next - tally_t'(push_count) + tally_t'(pushed_before);
    end else if (state_committed == FREE) begin
      if (recover) begin
        ahead_next = ahead + undone;
      end else if (ahead < popped) begin
        state_next = SPECULATIVE;
        age_next   = remaining + ahead;
      end else begin
        ahead_next = ahead - popped;
      end
    end else if (state_committed == SPECULATIVE && age_committed >= remaining - undone) begin
      state_next = FREE;
      ahead_next = age_committed - (remaining - undone);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_head  <= '0;
      in_flight   <= '0;
      free_count  <= tally_t'(INITIAL);
      owned_count <= tally_t'(FIRST - LOWEST);
      if (int'(watch_reg) < LOWEST || int'(watch_reg) >= FIRST + INITIAL) begin
        state <= ABSENT;
      end else if (int'(watch_reg) < FIRST) begin
        state <= OWNED;
      end else begin
        state <= FREE;
      end
      ahead <= tally_t'(watch_reg) - tally_t'(FIRST);
    end else begin
      model_head  <= head_next;
      in_flight   <= in_flight_next;
      free_count  <= free_next;
      owned_count <= owned_next;
      state       <= state_next;
      ahead       <= ahead_next;
      age         <= age_next;
    end
  end

  // cycles since reset, saturating
  logic [$clog2(InitialRows + 2)-1:0] since_reset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (int'(since_reset) <= InitialRows) begin
      since_reset <= since_reset + 1'b1;
    end
  end

  // what rename promises the free list
  always_comb begin
    if (reset_done && rst_n) begin
      assume (pop_count <= 3'(Ports) && commit_count <= 3'(Ports));
      if (!ready) begin
        assume (!pop_valid && push_valid == '0 && commit_count == '0 && !restore_checkpoint);
      end
      if (pop_valid) begin
        assume (!restore_committed && !restore_checkpoint);
        assume (tally_t'(pop_count) <= free_count);
      end
      assume (tally_t'(commit_count) <= in_flight);
      assume (tally_t'(push_count) <= owned_count + tally_t'(commit_count));
      assume (owned_next >= tally_t'(MAPPED));
      for (int port = 0; port < Ports; port++) begin
        if (push_valid[port]) begin
          assume (int'(push_reg[port]) >= LOWEST && int'(push_reg[port]) < FIRST + INITIAL);
          for (int other = port + 1; other < Ports; other++) begin
            assume (!push_valid[other] || push_reg[other] != push_reg[port]);
          end
        end
      end
      if (watched_pushed) begin
        assume (state_committed == OWNED);
      end
      if (restore_checkpoint && !restore_committed) begin
        assume (tally_t'(restore_back) <= remaining);
      end
    end
  end

  // properties
  always_comb begin
    if (reset_done) begin
      // the reset walk ends within its bound
      if (int'(since_reset) >= InitialRows) begin
        assert (ready);
      end

      // count and head agree with the reference
      assert (tally_t'(count) == free_count);
      assert (head == model_head);
    end

    if (reset_done && rst_n) begin
      // the watched register leaves exactly at its turn, and never while it is owned
      if (taking) begin
        for (int port = 0; port < Ports; port++) begin
          if (port < int'(pop_count)) begin
            if (state == FREE && ahead == tally_t'(port)) begin
              assert (head_reg[port] == watch_reg);
            end else begin
              assert (head_reg[port] != watch_reg);
            end
          end
        end
      end
    end
  end

  // reachability: the watched register taken again after a recovery and after a free
  logic recovered_once;
  logic freed_once;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recovered_once <= 1'b0;
      freed_once     <= 1'b0;
    end else begin
      if (state_committed == SPECULATIVE && state_next == FREE) begin
        recovered_once <= 1'b1;
      end
      if (watched_pushed) begin
        freed_once <= 1'b1;
      end
    end
  end

  always_comb begin
    if (reset_done && rst_n && taking && state == FREE && ahead < popped) begin
      cover (recovered_once);
      cover (freed_once);
    end
  end

  // white-box invariants over the slots between the committed head and the tail. They make
  // the properties above inductive, and they are proved with them.
  localparam pointer_t ResetTail =
      (INITIAL == SLOTS) ? {1'b1, IndexWidth'(0)} : {1'b0, IndexWidth'(INITIAL)};

  logic [WIDTH-1:0] slot_reg[SLOTS];
  pointer_t committed;
  pointer_t tail;
  place_t listed;

  assign committed = dut.committed_q;
  assign tail      = dut.tail_q;
  assign listed    = distance(committed, tail);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign slot_reg[slot] = dut.entries[slot/4][slot%4];
  end

  always_comb begin
    if (reset_done) begin
      assert (committed == retreat(model_head, place_t'(in_flight)));
      assert (int'(model_head[IndexWidth-1:0]) < SLOTS);
      assert (int'(committed[IndexWidth-1:0]) < SLOTS);
      assert (int'(tail[IndexWidth-1:0]) < SLOTS);
      assert (listed == place_t'(in_flight) + place_t'(free_count));
      assert (listed <= place_t'(SLOTS));
      assert (in_flight <= tally_t'(SLOTS) && free_count <= tally_t'(SLOTS));
      assert (owned_count <= tally_t'(Universe));
      assert (int'(dut.walk_q) <= InitialRows);
      assert (free_count + in_flight + owned_count == tally_t'(Universe));
      assert ((state == ABSENT) == (int'(watched) < LOWEST || int'(watched) >= FIRST + INITIAL));
      if (state == FREE) begin
        assert (ahead < free_count);
      end
      if (state == SPECULATIVE) begin
        assert (age < in_flight);
      end
      if (dut.walking) begin
        assert (model_head == '0 && in_flight == '0 && tail == ResetTail);
        assert (free_count == tally_t'(INITIAL) && owned_count == tally_t'(FIRST - LOWEST));
        assert (int'(since_reset) == int'(dut.walk_q));
        for (int slot = 0; slot < INITIAL; slot++) begin
          if (slot / 4 < int'(dut.walk_q)) begin
            assert (slot_reg[slot] == WIDTH'(FIRST + slot));
          end
        end
        if (int'(watched) >= FIRST && int'(watched) < FIRST + INITIAL) begin
          assert (state == FREE && ahead == tally_t'(watched) - tally_t'(FIRST));
        end else if (int'(watched) >= LOWEST && int'(watched) < FIRST) begin
          assert (state == OWNED);
        end
      end else begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          place_t offset;
          offset = (place_t'(slot) >= place_t'(committed[IndexWidth-1:0])) ?
              place_t'(slot) - place_t'(committed[IndexWidth-1:0]) :
              place_t'(slot + SLOTS) - place_t'(committed[IndexWidth-1:0]);
          if (offset < listed) begin
            assert (int'(slot_reg[slot]) >= LOWEST && int'(slot_reg[slot]) < FIRST + INITIAL);
            assert ((slot_reg[slot] == watched) ==
                    ((state == FREE && offset == place_t'(in_flight) + place_t'(ahead)) ||
                     (state == SPECULATIVE && offset == place_t'(age))));
          end
        end
      end
    end
  end

endmodule
