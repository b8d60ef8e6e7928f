module dgf_lsu_lq
  import dgf_pkg::*;
  import dgf_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation
    input  logic   [RENAME_WIDTH-1:0] alloc_valid,
    output lq_id_t [RENAME_WIDTH-1:0] next_lq,
    output logic   [      LQ_IDX_W:0] lq_free,

    // commit and kill
    input logic    [COMMIT_WIDTH-1:0] commit_load,
    input logic                       head_valid,
    input rob_id_t                    head,
    input logic                       kill_valid,
    input lq_id_t                     kill_lq,
    input logic                       flush,

    // writes from the load pipe
    input lq_fill_t         fill,
    input lq_update_t [1:0] update,
    input logic             held_set,
    input logic             held_data,

    // committed loads that were held
    output logic [2:0] commit_held_set,
    output logic [2:0] commit_held_data,

    // named stores from the store-set predictor
    input  set_name_t [QUEUE_WRITES-1:0] set_write,
    input  logic      [    LQ_IDX_W-1:0] named_query,
    output logic                         named_valid,
    output sq_id_t                       named_sq,
    input  logic                         sta_known,
    input  logic      [    SQ_IDX_W-1:0] sta_known_sq,

    // wake events
    input sq_id_t                 frontier,
    input sq_id_t                 sq_head,
    input logic                   data_event,
    input logic   [ SQ_IDX_W-1:0] data_event_sq,
    input logic                   refill_valid,
    input logic   [DC_MSHR_W-1:0] refill_mshr,
    input logic                   refill_error,
    input logic                   walk_pending,
    input logic                   head_idle,
    input logic                   head_answer,
    input logic                   head_answer_error,
    input logic   [ LQ_IDX_W-1:0] head_answer_lq,

    // replay
    output lq_replay_t                replay,
    output lq_payload_t               replay_payload,
    input  logic                      replay_take,
    output logic       [LQ_DEPTH-1:0] split_allowed,
    input  logic                      split_room,
    input  logic                      split_free,

    // search by a store address
    input  logic                                      search_valid,
    input  logic    [PAGE_OFFSET_W-4:0]               search_key,
    input  logic    [              7:0]               search_lanes,
    input  logic    [              7:0]               search_hi_lanes,
    input  sq_id_t                                    search_sq,
    input  logic    [              2:0]               pipe_valid,
    input  logic    [              2:0]               pipe_hi,
    input  logic    [              2:0][LQ_IDX_W-1:0] pipe_lq,
    output logic                                      mark_report,
    output rob_id_t                                   mark_rob,
    output logic                                      search_hit,
    output lq_id_t                                    search_hit_lq,
    input  logic    [     LQ_IDX_W-1:0]               completing_lq,
    output logic                                      completing_marked
);

  typedef logic [LQ_IDX_W-1:0] lq_idx_t;

  // entry state
  logic       [LQ_DEPTH-1:0]             valid;
  lq_state_e  [LQ_DEPTH-1:0]             state;
  load_wait_e [LQ_DEPTH-1:0]             reason;
  logic       [LQ_DEPTH-1:0][SQ_IDX_W:0] wait_tag;
  logic       [LQ_DEPTH-1:0]             head_op;
  logic       [LQ_DEPTH-1:0]             phase;
  logic       [LQ_DEPTH-1:0]             upper_half;
  logic       [LQ_DEPTH-1:0]             head_data;
  logic       [LQ_DEPTH-1:0]             bus_error;
  logic       [LQ_DEPTH-1:0]             mark;
  logic       [LQ_DEPTH-1:0]             has_addr;
  logic       [LQ_DEPTH-1:0]             named;
  logic       [LQ_DEPTH-1:0]             set_held;
  logic       [LQ_DEPTH-1:0]             data_held;

  // entry contents searched or read in the cycle of the pick
  logic       [PAGE_OFFSET_W-1:0]        page_offset   [LQ_DEPTH];
  mem_size_e                             size          [LQ_DEPTH];
  preg_t                                 pdst          [LQ_DEPTH];
  logic       [LQ_DEPTH-1:0]             pdst_valid;
  logic       [LQ_DEPTH-1:0]             pdst_fp;
  logic       [LQ_DEPTH-1:0]             crossing;
  rob_id_t                               rob           [LQ_DEPTH];
  sq_id_t                                sq            [LQ_DEPTH];
  sq_id_t                                named_store   [LQ_DEPTH];

  lq_id_t                                head_id;
  lq_id_t                                tail_id;
  // the picks read the head's index decoded, so their age masks start at a register
  logic       [LQ_DEPTH-1:0]             from_head;

  // a prefix or in log steps; the carry chain of bits & -bits would ripple across the queue
  function automatic logic [LQ_DEPTH-1:0] lowest_one(logic [LQ_DEPTH-1:0] bits);
    logic [LQ_DEPTH-1:0] seen;
    seen = bits;
    for (int step = 1; step < LQ_DEPTH; step = step * 2) seen = seen | (seen << step);
    return bits & ~(seen << 1);
  endfunction

  function automatic logic [LQ_DEPTH-1:0] at_or_after(lq_idx_t start);
    logic [LQ_DEPTH-1:0] mask;
    for (int e = 0; e < LQ_DEPTH; e++) mask[e] = (e >= int'(start));
    return mask;
  endfunction

  // the first of bits in queue order, where from_start marks the entries at or after the start
  function automatic logic [LQ_DEPTH-1:0] first_from(logic [LQ_DEPTH-1:0] bits,
                                                     logic [LQ_DEPTH-1:0] from_start);
    logic [LQ_DEPTH-1:0] upper;
    upper = bits & from_start;
    return (|upper) ? lowest_one(upper) : lowest_one(bits);
  endfunction

  function automatic lq_idx_t encode(logic [LQ_DEPTH-1:0] onehot);
    lq_idx_t index;
    index = '0;
    for (int e = 0; e < LQ_DEPTH; e++) begin
      if (onehot[e]) index = index | lq_idx_t'(e);
    end
    return index;
  endfunction

  // pointers
  logic [2:0] alloc_count;
  logic [2:0] commit_count;
  lq_id_t head_next;
  lq_id_t tail_next;
  logic [LQ_DEPTH-1:0] allocated;
  logic [LQ_DEPTH-1:0] killed;
  logic [LQ_DEPTH-1:0] released;
  logic [LQ_IDX_W:0] count_next;

  always_comb begin
    alloc_count  = '0;
    commit_count = '0;
    for (int k = 0; k < RENAME_WIDTH; k++) alloc_count = alloc_count + 3'(alloc_valid[k]);
    for (int k = 0; k < COMMIT_WIDTH; k++) commit_count = commit_count + 3'(commit_load[k]);
    head_next = lq_add(head_id, commit_count);
    released  = lq_span(head_id, head_next);
    killed    = '0;
    allocated = '0;
    if (flush) begin
      killed    = lq_span(head_next, tail_id);
      tail_next = head_next;
    end else if (kill_valid) begin
      killed    = lq_span(kill_lq, tail_id);
      tail_next = kill_lq;
    end else begin
      tail_next = lq_add(tail_id, alloc_count);
      allocated = lq_span(tail_id, tail_next);
    end
    if (tail_next.wrap == head_next.wrap) begin
      count_next = (LQ_IDX_W + 1)'(tail_next.idx) - (LQ_IDX_W + 1)'(head_next.idx);
    end else begin
      count_next = (LQ_IDX_W + 1)'(LQ_DEPTH) + (LQ_IDX_W + 1)'(tail_next.idx) -
          (LQ_IDX_W + 1)'(head_next.idx);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_id   <= '0;
      tail_id   <= '0;
      from_head <= '1;
      lq_free   <= (LQ_IDX_W + 1)'(LQ_DEPTH);
      for (int k = 0; k < RENAME_WIDTH; k++) next_lq[k] <= lq_add('0, 3'(k));
    end else begin
      head_id   <= head_next;
      tail_id   <= tail_next;
      from_head <= at_or_after(head_next.idx);
      lq_free   <= (LQ_IDX_W + 1)'(LQ_DEPTH) - count_next;
      for (int k = 0; k < RENAME_WIDTH; k++) next_lq[k] <= lq_add(tail_next, 3'(k));
    end
  end

  always_comb begin
    commit_held_set  = '0;
    commit_held_data = '0;
    for (int e = 0; e < LQ_DEPTH; e++) begin
      commit_held_set  = commit_held_set + 3'(released[e] && set_held[e]);
      commit_held_data = commit_held_data + 3'(released[e] && data_held[e]);
    end
  end

  // wake conditions
  logic [LQ_DEPTH-1:0] wakes;
  logic at_head;

  assign at_head = head_valid && (head == rob[head_id.idx]) && (sq_head == sq[head_id.idx]) &&
      head_idle;

  always_comb begin
    for (int e = 0; e < LQ_DEPTH; e++) begin
      case (reason[e])
        // the named store's address pass, or the frontier or the head passing it
        WAIT_STA: begin
          wakes[e] = (sta_known && (sta_known_sq == wait_tag[e][SQ_IDX_W-1:0])) || sq_before(
              sq_id_t'(wait_tag[e]), frontier) || sq_before(sq_id_t'(wait_tag[e]), sq_head);
        end
        WAIT_STD: begin
          wakes[e] = (data_event && (data_event_sq == wait_tag[e][SQ_IDX_W-1:0])) ||
              sq_before(sq_id_t'(wait_tag[e]), sq_head);
        end
        WAIT_ATOMIC: wakes[e] = sq_before(sq_id_t'(wait_tag[e]), sq_head);
        WAIT_FILL:   wakes[e] = refill_valid && (refill_mshr == wait_tag[e][DC_MSHR_W-1:0]);
        WAIT_TLB:    wakes[e] = !walk_pending;
        // only the oldest load can be the oldest macro-op
        WAIT_HEAD: begin
          wakes[e] = (head_id.idx == lq_idx_t'(e)) && at_head;
        end
        default:     wakes[e] = head_answer && (head_answer_lq == lq_idx_t'(e));
      endcase
      wakes[e] = wakes[e] && (state[e] == LQ_SLEEP);
    end
  end

  // The last free split buffer goes to the oldest load not yet complete, unless that load
  // already holds one.
  logic [LQ_DEPTH-1:0] open_mask;
  logic [LQ_DEPTH-1:0] oldest_open;

  always_comb begin
    for (int e = 0; e < LQ_DEPTH; e++) open_mask[e] = valid[e] && (state[e] != LQ_DONE);
    oldest_open   = first_from(open_mask, from_head);
    split_allowed = (|(oldest_open & phase)) ? '1 : oldest_open;
  end

  // replay select, oldest first; the load pipe drops a pick that a kill takes. The lower half
  // of a split load waits until a split buffer is free for it.
  logic    [LQ_DEPTH-1:0] ready_any;
  logic    [LQ_DEPTH-1:0] ready_simple;
  logic    [LQ_DEPTH-1:0] pick_any;
  logic    [LQ_DEPTH-1:0] pick_simple;
  logic                   last_allowed;
  logic                   use_any;
  logic    [LQ_DEPTH-1:0] replay_pick;
  lq_idx_t                replay_index;

  // A lower half that needs the last free buffer may go only where split_allowed lets it. Both
  // picks are formed from the entry state alone, and the buffer counts, which come late from the
  // pipe, choose between them at the end.
  always_comb begin
    for (int e = 0; e < LQ_DEPTH; e++) begin
      ready_any[e]    = valid[e] && (state[e] == LQ_READY);
      ready_simple[e] = ready_any[e] && (!crossing[e] || phase[e] || bus_error[e]);
    end
    pick_any     = first_from(ready_any, from_head);
    pick_simple  = first_from(ready_simple, from_head);
    last_allowed = |(oldest_open & (phase | (ready_any & crossing)));
    use_any      = split_room || (split_free && last_allowed);
    replay_pick  = use_any ? pick_any : pick_simple;
    replay_index = use_any ? encode(pick_any) : encode(pick_simple);
  end

  // each entry's replay fields are formed ahead of the pick and selected by its one-hot vector
  pass_e [LQ_DEPTH-1:0] entry_pass;
  logic  [LQ_DEPTH-1:0] entry_woken;

  always_comb begin
    for (int e = 0; e < LQ_DEPTH; e++) begin
      if (bus_error[e]) entry_pass[e] = PASS_FAULT;
      else if (head_data[e]) entry_pass[e] = PASS_HEAD_DATA;
      else if (crossing[e] && (phase[e] ^ upper_half[e])) entry_pass[e] = PASS_SPLIT_HI;
      else entry_pass[e] = PASS_NORMAL;
      entry_woken[e] = pdst_valid[e] &&
          ((entry_pass[e] == PASS_NORMAL && !head_op[e] && !crossing[e]) ||
           (crossing[e] && phase[e]) || entry_pass[e] == PASS_HEAD_DATA);
    end
  end

  // the bits that the wakeup and the kill check need first take the choice between the picks last
  function automatic logic [1:0] picked(logic [LQ_DEPTH-1:0] field, logic [LQ_DEPTH-1:0] any,
                                        logic [LQ_DEPTH-1:0] simple);
    return {|(any & field), |(simple & field)};
  endfunction

  always_comb begin
    logic [$bits(pass_e)-1:0] pass_bits;
    logic [1:0] woken;
    logic [1:0] pdst_fp_picked;
    logic [1:0] from_head_picked;
    woken             = picked(entry_woken, pick_any, pick_simple);
    pdst_fp_picked    = picked(pdst_fp, pick_any, pick_simple);
    from_head_picked  = picked(from_head, pick_any, pick_simple);
    pass_bits         = '0;
    replay.valid      = use_any ? |ready_any : |ready_simple;
    replay.woken      = use_any ? woken[1] : woken[0];
    replay.lq.idx     = replay_index;
    replay.lq.wrap    = (use_any ? from_head_picked[1] : from_head_picked[0]) ? head_id.wrap :
        !head_id.wrap;
    replay.pdst       = '0;
    replay.pdst_valid = |(replay_pick & pdst_valid);
    replay.pdst_fp    = use_any ? pdst_fp_picked[1] : pdst_fp_picked[0];
    replay.held       = |(replay_pick & phase);
    for (int e = 0; e < LQ_DEPTH; e++) begin
      replay.pdst = replay.pdst | ({$bits(preg_t) {replay_pick[e]}} & pdst[e]);
      pass_bits   = pass_bits | ({$bits(pass_e) {replay_pick[e]}} & entry_pass[e]);
    end
    replay.pass = pass_e'(pass_bits);
  end

  // The payload array is read at every pick and written only by a load's first pass, which
  // comes before the load can be picked. A macro read lands a cycle later, where the pipe
  // registered the picked entry before.
  lq_payload_t fill_payload;

  always_comb begin
    fill_payload.vaddr         = fill.vaddr;
    fill_payload.size          = fill.size;
    fill_payload.unsigned_load = fill.unsigned_load;
    fill_payload.lr            = fill.lr;
    fill_payload.rob           = fill.rob;
    fill_payload.sq            = fill.sq;
    fill_payload.pc_hash       = fill.pc_hash;
  end

  dgf_ram_1r1w #(
      .DEPTH       (LQ_DEPTH),
      .WIDTH       ($bits(lq_payload_t)),
      .PREFER_MACRO(1'b1)
  ) u_payload (
      .clk       (clk),
      .read_en   (1'b1),
      .read_addr (replay_index),
      .read_data (replay_payload),
      .write_en  (fill.valid),
      .write_addr(fill.lq),
      .write_data(fill_payload)
  );

  // complete loads, as commit expects them
  logic [LQ_DEPTH-1:0] done_mask;

  always_comb begin
    for (int e = 0; e < LQ_DEPTH; e++) done_mask[e] = (state[e] == LQ_DONE);
  end

  // search by a store address: younger loads that already have their bytes. Each half of a
  // split load has them from its own pass on and while it sits in a buffer.
  logic [LQ_DEPTH-1:0] hit;
  logic [LQ_DEPTH-1:0] match;
  logic [LQ_DEPTH-1:0] in_pipe;
  logic [LQ_DEPTH-1:0] in_pipe_hi;
  logic [PAGE_OFFSET_W-4:0] key_up;
  logic [PAGE_OFFSET_W-4:0] key_down;

  assign key_up   = search_key + 1'b1;
  assign key_down = search_key - 1'b1;

  always_comb begin
    for (int e = 0; e < LQ_DEPTH; e++) begin
      logic [PAGE_OFFSET_W-4:0] offset;
      logic [7:0] lower_lanes;
      logic [7:0] upper_lanes;
      logic lower_same;
      logic upper_same;
      in_pipe[e] = 1'b0;
      in_pipe_hi[e] = 1'b0;
      for (int s = 0; s < 3; s++) begin
        in_pipe[e] = in_pipe[e] || (pipe_valid[s] && (pipe_lq[s] == lq_idx_t'(e)));
        in_pipe_hi[e] = in_pipe_hi[e] || (pipe_hi[s] && (pipe_lq[s] == lq_idx_t'(e)));
      end
      // the page number is not compared: a match in another page costs only a refetch
      offset = page_offset[e][PAGE_OFFSET_W-1:3];
      lower_lanes = access_lanes(page_offset[e][2:0], size[e], 1'b0);
      upper_lanes = access_lanes(page_offset[e][2:0], size[e], 1'b1);
      lower_same = ((offset == search_key) && |(lower_lanes & search_lanes)) ||
          ((offset == key_up) && |(lower_lanes & search_hi_lanes));
      upper_same = ((offset == key_down) && |(upper_lanes & search_lanes)) ||
          ((offset == search_key) && |(upper_lanes & search_hi_lanes));
      match[e] = valid[e] && has_addr[e] && sq_before(search_sq, sq[e]) &&
          ((lower_same && (done_mask[e] || in_pipe[e] || (phase[e] && !upper_half[e]))) ||
           (upper_same && (done_mask[e] || in_pipe_hi[e] || (phase[e] && upper_half[e]))));
      hit[e] = search_valid && match[e];
    end
  end

  always_comb begin
    logic [LQ_DEPTH-1:0] done_hit;
    logic [LQ_DEPTH-1:0] oldest;
    for (int e = 0; e < LQ_DEPTH; e++) done_hit[e] = hit[e] && done_mask[e];
    oldest      = first_from(done_hit, from_head);
    mark_report = |done_hit;
    mark_rob    = '0;
    for (int e = 0; e < LQ_DEPTH; e++)
    mark_rob = mark_rob | ({$bits(rob_id_t) {oldest[e]}} & rob[e]);
  end

  // the wrap bit comes from the one-hot pick, so it does not wait for the encoder
  always_comb begin
    logic [LQ_DEPTH-1:0] pick;
    pick               = first_from(match, from_head);
    search_hit         = |match;
    search_hit_lq.idx  = encode(pick);
    search_hit_lq.wrap = (|(pick & from_head)) ? head_id.wrap : !head_id.wrap;
  end

  assign named_valid = named[named_query];
  assign named_sq    = named_store[named_query];

  assign completing_marked = mark[completing_lq] || hit[completing_lq];

  // pass results; DC2 and DC3 never end the same load in one cycle
  logic       [LQ_DEPTH-1:0] updated;
  lq_update_t [LQ_DEPTH-1:0] written;
  logic       [         1:0] filled;
  logic       [LQ_DEPTH-1:0] written_filled;

  // A fill that lands as the miss is reported wakes the load at once. The pipe compares the
  // miss's own mshr, so the check does not wait for the wait tag's select.
  always_comb begin
    for (int u = 0; u < 2; u++) filled[u] = update[u].refilled;
  end

  always_comb begin
    for (int e = 0; e < LQ_DEPTH; e++) begin
      updated[e] = 1'b0;
      written[e] = update[0];
      written_filled[e] = filled[0];
      for (int u = 0; u < 2; u++) begin
        if (update[u].valid && (update[u].lq == lq_idx_t'(e))) begin
          updated[e] = 1'b1;
          written[e] = update[u];
          written_filled[e] = filled[u];
        end
      end
    end
  end

  // entry state updates
  always_ff @(posedge clk) begin
    for (int e = 0; e < LQ_DEPTH; e++) begin
      if (!rst_n) begin
        valid[e] <= 1'b0;
      end else if (allocated[e]) begin
        valid[e]      <= 1'b1;
        state[e]      <= LQ_IDLE;
        reason[e]     <= WAIT_STA;
        head_op[e]    <= 1'b0;
        phase[e]      <= 1'b0;
        upper_half[e] <= 1'b0;
        head_data[e]  <= 1'b0;
        bus_error[e]  <= 1'b0;
        mark[e]       <= 1'b0;
        has_addr[e]   <= 1'b0;
        named[e]      <= 1'b0;
        set_held[e]   <= 1'b0;
        data_held[e]  <= 1'b0;
      end else if (killed[e] || released[e]) begin
        valid[e] <= 1'b0;
      end else begin
        for (int w = 0; w < QUEUE_WRITES; w++) begin
          if (set_write[w].valid && (set_write[w].lq == lq_idx_t'(e)))
            named[e] <= set_write[w].named;
        end
        if (fill.valid && (fill.lq == lq_idx_t'(e))) has_addr[e] <= 1'b1;
        if (hit[e]) mark[e] <= 1'b1;
        if (held_set && (update[0].lq == lq_idx_t'(e))) set_held[e] <= 1'b1;
        if (held_data && (update[0].lq == lq_idx_t'(e))) data_held[e] <= 1'b1;

        if (updated[e]) begin
          state[e]      <= written[e].state;
          reason[e]     <= written[e].reason;
          wait_tag[e]   <= written[e].wait_tag;
          head_op[e]    <= written[e].head_op;
          phase[e]      <= written[e].phase;
          upper_half[e] <= written[e].upper;
          head_data[e]  <= 1'b0;
          if (written[e].clear_mark) mark[e] <= 1'b0;
          if (written_filled[e]) begin
            state[e] <= LQ_READY;
            if (refill_error) bus_error[e] <= 1'b1;
          end
        end else if (replay_take && replay_pick[e]) begin
          state[e] <= LQ_PIPE;
        end else if (wakes[e]) begin
          state[e] <= LQ_READY;
          if (reason[e] == WAIT_FILL && refill_error) bus_error[e] <= 1'b1;
          if (reason[e] == WAIT_HEAD_DATA) begin
            if (head_answer_error) bus_error[e] <= 1'b1;
            else head_data[e] <= 1'b1;
          end
        end
      end
    end
  end

  // entry contents, not reset
  always_ff @(posedge clk) begin
    for (int e = 0; e < LQ_DEPTH; e++) begin
      for (int w = 0; w < QUEUE_WRITES; w++) begin
        if (set_write[w].valid && (set_write[w].lq == lq_idx_t'(e)))
          named_store[e] <= set_write[w].sq;
      end
      if (fill.valid && (fill.lq == lq_idx_t'(e))) begin
        page_offset[e] <= fill.vaddr[PAGE_OFFSET_W-1:0];
        size[e]        <= fill.size;
        pdst[e]        <= fill.pdst;
        pdst_valid[e]  <= fill.pdst_valid;
        pdst_fp[e]     <= fill.pdst_fp;
        crossing[e]    <= crosses(fill.vaddr[2:0], fill.size);
        rob[e]         <= fill.rob;
        sq[e]          <= fill.sq;
      end
    end
  end

endmodule
