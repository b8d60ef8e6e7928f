module dgf_decode_align
  import dgf_pkg::*;
  import dgf_decode_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
           dgf_packet_if.decode                      packet,
    input  logic                                     pred_taken,
    input  logic                [FETCH_OFFSET_W-1:1] pred_offset,
    input  vaddr_t                                   pred_target,
    input  logic                                     advance,
    input  logic                                     hold,
    input  logic                                     clear,
    output slot_t               [  DECODE_WIDTH-1:0] slots,
    output vaddr_t              [               1:0] packet_pc,
    output vaddr_t              [               1:0] packet_target,
    output logic                                     release_valid,
    output ftq_idx_t                                 release_ftq,
    output logic                                     release_has_branch
);

  localparam int Halfwords = FETCH_HALFWORDS;
  localparam int OFFSET_BITS = FETCH_OFFSET_W - 1;

  // a packet as the aligner sees it
  typedef struct packed {
    logic                       present;
    logic [Halfwords-1:0][15:0] data;
    logic [Halfwords-1:0]       live;
    vaddr_t                     pc;
    ftq_idx_t                   ftq;
    logic                       cut;
    vaddr_t                     target;
    logic                       fault;
    exc_cause_e                 cause;
    logic                       has_branch;
  } view_t;

  // fetch buffer of two packets, oldest first
  view_t [1:0] buffer;
  logic [1:0] buffer_present;
  logic stopped;
  logic accept;
  logic tail_pair;

  view_t first;
  view_t second;
  view_t [1:0] buffer_next;
  view_t incoming;
  logic incoming_present;
  logic [Halfwords-1:0] incoming_live;
  logic [Halfwords-1:0] incoming_control;
  logic incoming_branch;

  // group result
  logic [OFFSET_BITS-1:0] next_position;
  logic first_done;
  logic second_used;
  logic second_done;
  logic stop;

  // incoming packet, masked after a predicted exit
  always_comb begin
    for (int h = 0; h < Halfwords; h++) begin
      if (packet.fault_valid) begin
        incoming_live[h] = (h == int'(packet.pc.addr[FETCH_OFFSET_W-1:1]));
      end else begin
        incoming_live[h] = packet.halfword_valid[h] && (!pred_taken || (h <= int'(pred_offset)));
      end
    end
  end

  // a block counts as holding a branch when any fetched halfword could open a control transfer,
  // whatever the boundaries; the filter may then miss a branch-free block but never gates a branch
  always_comb begin
    for (int h = 0; h < Halfwords; h++) begin
      incoming_control[h] = raw_is_control({16'b0, packet.data[h]});
    end
  end

  assign incoming_branch = packet.fault_valid || |(incoming_control & packet.halfword_valid);
  assign incoming_present = packet.valid && !hold && !stopped;
  // a buffer left holding only the two halves of one straddling instruction is emptied by the
  // next group that advances, so a packet is taken behind it in that cycle
  assign tail_pair = (buffer_present == 2'b11) && (first.live == Halfwords'(1 << (Halfwords - 1))) &&
      (second.live == Halfwords'(1)) && ((first.data[Halfwords-1][1:0] == 2'b11) || first.fault);
  assign accept = incoming_present && (!buffer_present[1] || (tail_pair && advance));
  // no packet is taken in reset, the first cycle of which still sees the old buffer
  assign packet.ready = accept && rst_n;

  always_comb begin
    incoming.present    = incoming_present;
    incoming.data       = packet.data;
    incoming.live       = incoming_live;
    incoming.pc         = packet.pc;
    incoming.ftq        = packet.ftq;
    incoming.cut        = pred_taken && !packet.fault_valid;
    incoming.target     = pred_target;
    incoming.fault      = packet.fault_valid;
    incoming.cause      = packet.fault_cause;
    incoming.has_branch = incoming_branch;
  end

  // window of two packets
  always_comb begin
    first          = buffer[0];
    second         = buffer[1];
    first.present  = buffer_present[0];
    second.present = buffer_present[1];
  end

  function automatic logic [3:0] lowest(logic [Halfwords-1:0] mask);
    for (int h = 0; h < Halfwords; h++) begin
      if (mask[h]) return 4'(h);
    end
    return 4'd0;
  endfunction

  function automatic logic [3:0] highest(logic [Halfwords-1:0] mask);
    for (int h = Halfwords - 1; h >= 0; h--) begin
      if (mask[h]) return 4'(h);
    end
    return 4'd0;
  endfunction

  // pick four
  always_comb begin
    logic [3:0] first_low;
    logic [3:0] first_high;
    logic [3:0] second_low;
    logic [3:0] second_high;
    logic in_second;
    logic [3:0] offset;
    logic ended;
    logic [15:0] low_half;
    logic [15:0] high_half;
    logic wide;
    logic [3:0] end_offset;
    logic end_in_second;
    // the packet of the current slot; its fault and flags are read through first and second
    /* verilator lint_off UNUSEDSIGNAL */
    view_t source;
    /* verilator lint_on UNUSEDSIGNAL */

    low_half      = '0;
    high_half     = '0;
    wide          = 1'b0;
    end_offset    = '0;
    end_in_second = 1'b0;
    source        = first;
    first_low     = lowest(first.live);
    first_high    = highest(first.live);
    second_low    = lowest(second.live);
    second_high   = highest(second.live);
    slots         = '0;
    stop          = 1'b0;
    ended         = stopped || !first.present || (first.live == '0);
    in_second     = 1'b0;
    offset        = first_low;
    second_used   = 1'b0;
    first_done    = 1'b0;
    second_done   = 1'b0;

    for (int i = 0; i < DECODE_WIDTH; i++) begin
      // step into the second packet past the end of the first
      if (!ended && !in_second && first_done) begin
        if (second.present && (second.live != '0)) begin
          in_second   = 1'b1;
          second_used = 1'b1;
          offset      = second_low;
        end else begin
          ended = 1'b1;
        end
      end
      if (!ended && in_second && second_done) begin
        ended = 1'b1;
      end

      source = in_second ? second : first;

      if (!ended) begin
        low_half              = source.data[offset];
        wide                  = (low_half[1:0] == 2'b11);
        high_half             = '0;
        end_offset            = offset;
        end_in_second         = in_second;

        slots[i].start_second = in_second;
        slots[i].start_offset = offset;
        slots[i].end_second   = in_second;
        slots[i].ftq          = source.ftq;
        slots[i].end_offset   = offset;

        if (source.fault) begin
          // a faulting packet gives one macro-op at its start
          slots[i].valid       = 1'b1;
          slots[i].fault.valid = 1'b1;
          slots[i].fault.cause = source.cause;
          stop                 = 1'b1;
          ended                = 1'b1;
          if (in_second) second_done = 1'b1;
          else first_done = 1'b1;
        end else if (!wide) begin
          slots[i].valid = 1'b1;
          slots[i].raw   = {16'b0, low_half};
          slots[i].rvc   = 1'b1;
          slots[i].exit  = source.cut && (offset == (in_second ? second_high : first_high));
        end else if (offset != (in_second ? second_high : first_high)) begin
          high_half = source.data[4'(offset+1'b1)];
          end_offset = offset + 1'b1;
          slots[i].valid = 1'b1;
          slots[i].raw = {high_half, low_half};
          slots[i].end_offset = end_offset;
          slots[i].exit = source.cut && (end_offset == (in_second ? second_high : first_high));
        end else if (source.cut) begin
          // predicted exit on the first half of a wide instruction
          slots[i].valid = 1'b1;
          slots[i].cut   = 1'b1;
          slots[i].raw   = {16'b0, low_half};
          stop           = 1'b1;
          ended          = 1'b1;
          if (in_second) second_done = 1'b1;
          else first_done = 1'b1;
        end else if (!in_second && second.present && (second.live != '0)) begin
          // straddle into the next block
          second_used   = 1'b1;
          end_in_second = 1'b1;
          if (second.fault) begin
            slots[i].valid            = 1'b1;
            slots[i].raw              = {16'b0, low_half};
            slots[i].fault.valid      = 1'b1;
            slots[i].fault.cause      = second.cause;
            slots[i].fault.tval_upper = 1'b1;
            slots[i].end_second       = 1'b1;
            slots[i].ftq              = second.ftq;
            stop                      = 1'b1;
            ended                     = 1'b1;
            first_done                = 1'b1;
            second_done               = 1'b1;
          end else begin
            high_half           = second.data[second_low];
            end_offset          = second_low;
            slots[i].valid      = 1'b1;
            slots[i].raw        = {high_half, low_half};
            slots[i].ftq        = second.ftq;
            slots[i].end_second = 1'b1;
            slots[i].end_offset = end_offset;
            slots[i].exit       = second.cut && (second_low == second_high);
          end
        end else begin
          // wait for the rest of a straddling instruction
          ended = 1'b1;
        end

        if (slots[i].valid && !slots[i].cut && !slots[i].fault.valid) begin
          if (end_in_second && !in_second) begin
            first_done = 1'b1;
            in_second  = 1'b1;
            offset     = end_offset + 1'b1;
            if (end_offset == second_high) second_done = 1'b1;
          end else if (end_offset == (in_second ? second_high : first_high)) begin
            if (in_second) second_done = 1'b1;
            else first_done = 1'b1;
          end else begin
            offset = end_offset + 1'b1;
          end
          // a branch record closes the group
          if (raw_takes_record(slots[i].raw)) begin
            ended = 1'b1;
          end
        end
      end
    end
    next_position = offset;
  end

  // buffer update: what the group left, then the packet taken this cycle
  always_comb begin
    view_t kept_first;
    view_t kept_second;
    kept_first  = first;
    kept_second = second;
    for (int h = 0; h < Halfwords; h++) begin
      kept_first.live[h]  = first.live[h] && (h >= int'(next_position));
      kept_second.live[h] = second.live[h] && (!second_used || (h >= int'(next_position)));
    end
    if (!advance) begin
      kept_first  = first;
      kept_second = second;
    end else begin
      if (first_done || stop) kept_first.present = 1'b0;
      if (second_done || stop) kept_second.present = 1'b0;
    end
    if (kept_first.present) begin
      buffer_next[0] = kept_first;
      buffer_next[1] = kept_second.present ? kept_second : incoming;
      buffer_next[1].present = kept_second.present || accept;
    end else if (kept_second.present) begin
      buffer_next[0] = kept_second;
      buffer_next[1] = incoming;
      buffer_next[1].present = accept;
    end else begin
      buffer_next[0] = incoming;
      buffer_next[0].present = accept;
      buffer_next[1] = incoming;
      buffer_next[1].present = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_present <= '0;
      stopped        <= 1'b0;
    end else if (clear) begin
      buffer_present <= '0;
      stopped        <= 1'b0;
    end else begin
      buffer_present[0] <= buffer_next[0].present;
      buffer_present[1] <= buffer_next[1].present;
      if (advance && stop) stopped <= 1'b1;
    end
  end

  // packet payload, not reset
  always_ff @(posedge clk) begin
    for (int b = 0; b < 2; b++) begin
      buffer[b].present    <= 1'b0;
      buffer[b].data       <= buffer_next[b].data;
      buffer[b].live       <= buffer_next[b].live;
      buffer[b].pc         <= buffer_next[b].pc;
      buffer[b].ftq        <= buffer_next[b].ftq;
      buffer[b].cut        <= buffer_next[b].cut;
      buffer[b].target     <= buffer_next[b].target;
      buffer[b].fault      <= buffer_next[b].fault;
      buffer[b].cause      <= buffer_next[b].cause;
      buffer[b].has_branch <= buffer_next[b].has_branch;
    end
  end

  assign packet_pc[0]     = first.pc;
  assign packet_pc[1]     = second.pc;
  assign packet_target[0] = first.target;
  assign packet_target[1] = second.target;

  // release the youngest block finished in this group
  always_comb begin
    release_valid      = 1'b0;
    release_ftq        = first.ftq;
    release_has_branch = first.has_branch;
    if (second_done) begin
      release_valid      = 1'b1;
      release_ftq        = second.ftq;
      release_has_branch = second.has_branch;
    end else if (first_done) begin
      release_valid = 1'b1;
    end
  end

endmodule
