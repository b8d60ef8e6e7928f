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
    logic [Halfwords-1:0]       wide;
    logic [Halfwords-1:0]       record;
    vaddr_t                     pc;
    ftq_idx_t                   ftq;
    logic                       cut;
    vaddr_t                     target;
    logic                       fault;
    exc_cause_e                 cause;
    logic                       has_branch;
  } view_t;

  // what the pick reads along its chain, kept in window order
  typedef struct packed {
    logic [Halfwords-1:0] live;
    logic [Halfwords-1:0] wide;
    logic [Halfwords-1:0] record;
    logic                 cut;
    logic                 fault;
  } flags_t;

  // the rest of a packet, stored once in the place it is written to
  typedef struct packed {
    logic [Halfwords-1:0][15:0] data;
    vaddr_t                     pc;
    ftq_idx_t                   ftq;
    vaddr_t                     target;
    exc_cause_e                 cause;
    logic                       has_branch;
  } payload_t;

  // Fetch buffer of three packets. The flags are kept oldest first, and the payloads sit in a
  // ring whose head is the place of the oldest. The pick reads the two oldest packets.
  localparam int Places = 3;
  typedef logic [1:0] place_t;

  flags_t [Places-1:0] buffer_flags;
  payload_t [Places-1:0] storage;
  place_t head;
  place_t write_place;
  logic [Places-1:0] head_hot;
  logic [Places-1:0] second_hot;
  logic [Places-1:0] buffer_present;
  logic stopped;
  logic accept;

  view_t first;
  view_t second;
  flags_t [Places-1:0] flags_next;
  logic [Places-1:0] present_next;
  place_t head_next;
  flags_t incoming_flags;
  payload_t incoming_payload;
  logic incoming_present;
  logic [Halfwords-1:0] incoming_live;
  logic [Halfwords-1:0] incoming_control;
  logic incoming_branch;

  // group result
  logic [Halfwords-1:0] next_hot;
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
  // a packet is taken only into room left at the start of the cycle, never behind the group
  assign accept = incoming_present && !buffer_present[Places-1];
  // no packet is taken in reset, the first cycle of which still sees the old buffer
  assign packet.ready = accept && rst_n;

  always_comb begin
    incoming_flags.live         = incoming_live;
    incoming_flags.cut          = pred_taken && !packet.fault_valid;
    incoming_flags.fault        = packet.fault_valid;
    incoming_payload.data       = packet.data;
    incoming_payload.pc         = packet.pc;
    incoming_payload.ftq        = packet.ftq;
    incoming_payload.target     = pred_target;
    incoming_payload.cause      = packet.fault_cause;
    incoming_payload.has_branch = incoming_branch;
    for (int h = 0; h < Halfwords; h++) begin
      incoming_flags.wide[h]   = (packet.data[h][1:0] == 2'b11);
      incoming_flags.record[h] = raw_takes_record({16'b0, packet.data[h]});
    end
  end

  function automatic view_t view(logic present, flags_t flags, payload_t payload);
    view_t result;
    result.present    = present;
    result.live       = flags.live;
    result.wide       = flags.wide;
    result.record     = flags.record;
    result.cut        = flags.cut;
    result.fault      = flags.fault;
    result.data       = payload.data;
    result.pc         = payload.pc;
    result.ftq        = payload.ftq;
    result.target     = payload.target;
    result.cause      = payload.cause;
    result.has_branch = payload.has_branch;
    return result;
  endfunction

  // ring places of the two oldest packets
  function automatic place_t ring_next(place_t place);
    return (place == place_t'(Places - 1)) ? '0 : place + place_t'(1);
  endfunction

  function automatic payload_t ring_read(logic [Places-1:0] hot, payload_t [Places-1:0] places);
    payload_t result;
    result = '0;
    for (int place = 0; place < Places; place++) begin
      result = result | ({$bits(payload_t) {hot[place]}} & places[place]);
    end
    return result;
  endfunction

  always_comb begin
    for (int place = 0; place < Places; place++) begin
      head_hot[place]   = head == place_t'(place);
      second_hot[place] = ring_next(head) == place_t'(place);
    end
  end

  // window of two packets
  assign first  = view(buffer_present[0], buffer_flags[0], ring_read(head_hot, storage));
  assign second = view(buffer_present[1], buffer_flags[1], ring_read(second_hot, storage));

  // lowest and highest live halfword of a packet, one-hot
  function automatic logic [Halfwords-1:0] lowest(logic [Halfwords-1:0] mask);
    logic [Halfwords-1:0] hot;
    hot = '0;
    for (int h = Halfwords - 1; h >= 0; h--) begin
      if (mask[h]) hot = Halfwords'(1 << h);
    end
    return hot;
  endfunction

  function automatic logic [Halfwords-1:0] highest(logic [Halfwords-1:0] mask);
    logic [Halfwords-1:0] hot;
    hot = '0;
    for (int h = 0; h < Halfwords; h++) begin
      if (mask[h]) hot = Halfwords'(1 << h);
    end
    return hot;
  endfunction

  function automatic logic [OFFSET_BITS-1:0] encode(logic [Halfwords-1:0] hot);
    logic [OFFSET_BITS-1:0] index;
    index = '0;
    for (int h = 0; h < Halfwords; h++) begin
      if (hot[h]) index = index | OFFSET_BITS'(h);
    end
    return index;
  endfunction

  function automatic logic [15:0] pick_half(logic [Halfwords-1:0] hot,
                                            logic [Halfwords-1:0][15:0] data);
    logic [15:0] half;
    half = '0;
    for (int h = 0; h < Halfwords; h++) begin
      half = half | ({16{hot[h]}} & data[h]);
    end
    return half;
  endfunction

  // halfword flags come with the packet, so the pick chain only walks one-hot positions
  logic [1:0][Halfwords-1:0] window_wide;
  logic [1:0][Halfwords-1:0] window_record;
  logic [1:0][Halfwords-1:0] window_low;
  logic [1:0][Halfwords-1:0] window_high;
  logic second_open;
  logic [15:0] second_low_half;

  always_comb begin
    window_wide[0]   = first.wide;
    window_wide[1]   = second.wide;
    window_record[0] = first.record;
    window_record[1] = second.record;
    window_low[0]    = lowest(first.live);
    window_low[1]    = lowest(second.live);
    window_high[0]   = highest(first.live);
    window_high[1]   = highest(second.live);
    second_open      = second.present && (second.live != '0);
    second_low_half  = pick_half(window_low[1], second.data);
  end

  // pick four
  always_comb begin
    logic [Halfwords-1:0] position;
    logic [Halfwords-1:0] after;
    logic in_second;
    logic ended;
    logic wide;
    logic at_high;
    logic end_at_high;
    logic record;
    logic [15:0] low_half;
    logic [15:0] high_half;
    // the packet of the current slot; its fault and flags are read through first and second
    /* verilator lint_off UNUSEDSIGNAL */
    view_t source;
    /* verilator lint_on UNUSEDSIGNAL */

    source      = first;
    slots       = '0;
    stop        = 1'b0;
    ended       = stopped || !first.present || (first.live == '0);
    in_second   = 1'b0;
    position    = window_low[0];
    second_used = 1'b0;
    first_done  = 1'b0;
    second_done = 1'b0;

    for (int i = 0; i < DECODE_WIDTH; i++) begin
      // step into the second packet past the end of the first
      if (!ended && !in_second && first_done) begin
        if (second_open) begin
          in_second   = 1'b1;
          second_used = 1'b1;
          position    = window_low[1];
        end else begin
          ended = 1'b1;
        end
      end
      if (!ended && in_second && second_done) begin
        ended = 1'b1;
      end

      source      = in_second ? second : first;
      wide        = |(position & window_wide[in_second]);
      record      = |(position & window_record[in_second]);
      at_high     = |(position & window_high[in_second]);
      end_at_high = |((position << 1) & window_high[in_second]);
      low_half    = pick_half(position, source.data);
      high_half   = pick_half(position << 1, source.data);
      after       = position;

      if (!ended) begin
        slots[i].start_second = in_second;
        slots[i].start_offset = encode(position);
        slots[i].end_second   = in_second;
        slots[i].ftq          = source.ftq;
        slots[i].end_offset   = encode(position);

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
          slots[i].exit  = source.cut && at_high;
          if (at_high) begin
            if (in_second) second_done = 1'b1;
            else first_done = 1'b1;
          end else begin
            after = position << 1;
          end
        end else if (!at_high) begin
          slots[i].valid      = 1'b1;
          slots[i].raw        = {high_half, low_half};
          slots[i].end_offset = encode(position << 1);
          slots[i].exit       = source.cut && end_at_high;
          if (end_at_high) begin
            if (in_second) second_done = 1'b1;
            else first_done = 1'b1;
          end else begin
            after = position << 2;
          end
        end else if (source.cut) begin
          // predicted exit on the first half of a wide instruction
          slots[i].valid = 1'b1;
          slots[i].cut   = 1'b1;
          slots[i].raw   = {16'b0, low_half};
          stop           = 1'b1;
          ended          = 1'b1;
          if (in_second) second_done = 1'b1;
          else first_done = 1'b1;
        end else if (!in_second && second_open) begin
          // straddle into the next block
          second_used = 1'b1;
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
            slots[i].valid      = 1'b1;
            slots[i].raw        = {second_low_half, low_half};
            slots[i].ftq        = second.ftq;
            slots[i].end_second = 1'b1;
            slots[i].end_offset = encode(window_low[1]);
            slots[i].exit       = second.cut && (window_low[1] == window_high[1]);
            first_done          = 1'b1;
            in_second           = 1'b1;
            after               = window_low[1] << 1;
            if (window_low[1] == window_high[1]) second_done = 1'b1;
          end
        end else begin
          // wait for the rest of a straddling instruction
          ended = 1'b1;
        end

        // a branch record closes the group
        if (slots[i].valid && !slots[i].cut && !slots[i].fault.valid && record) begin
          ended = 1'b1;
        end
      end
      position = after;
    end
    next_hot = position;
  end

  // buffer update: what the group left, then the packet taken this cycle
  function automatic logic [Halfwords-1:0] at_or_past(logic [Halfwords-1:0] hot);
    logic [Halfwords-1:0] mask;
    mask[0] = hot[0];
    for (int h = 1; h < Halfwords; h++) mask[h] = mask[h-1] || hot[h];
    return mask;
  endfunction

  function automatic flags_t with_live(flags_t flags, logic [Halfwords-1:0] live);
    flags_t result;
    result      = flags;
    result.live = live;
    return result;
  endfunction

  // a packet goes into the ring place behind the packets present at the start of the cycle, so
  // the payload write never waits for the group
  always_comb begin
    case (buffer_present)
      3'b001:  write_place = ring_next(head);
      3'b011:  write_place = ring_next(ring_next(head));
      default: write_place = head;
    endcase
  end

  always_comb begin
    logic [Halfwords-1:0] first_left;
    logic [Halfwords-1:0] second_left;
    logic first_kept;
    logic second_kept;
    flags_t second_or_incoming;
    flags_t third_or_incoming;
    logic [Halfwords-1:0] reached;
    reached = at_or_past(next_hot);
    for (int h = 0; h < Halfwords; h++) begin
      first_left[h]  = first.live[h] && reached[h];
      second_left[h] = second.live[h] && (!second_used || reached[h]);
    end
    first_kept  = first.present;
    second_kept = second.present;
    if (!advance) begin
      first_left  = first.live;
      second_left = second.live;
    end else begin
      if (first_done || stop) first_kept = 1'b0;
      if (second_done || stop) second_kept = 1'b0;
    end
    // The group takes packets from the front only, so what stays is a run at the end and the
    // incoming packet joins behind it. A group that keeps the first packet has not touched the
    // second. The choices that do not depend on the group are made first, because first_kept
    // and second_kept come late. The third place stays even after a stop, which leaves nothing
    // to pick until the clear.
    second_or_incoming = buffer_present[1] ? buffer_flags[1] : incoming_flags;
    third_or_incoming  = buffer_present[2] ? buffer_flags[2] : incoming_flags;

    if (first_kept) begin
      flags_next[0] = with_live(buffer_flags[0], first_left);
      flags_next[1] = second_or_incoming;
      flags_next[2] = third_or_incoming;
    end else if (second_kept) begin
      flags_next[0] = with_live(buffer_flags[1], second_left);
      flags_next[1] = third_or_incoming;
      flags_next[2] = incoming_flags;
    end else begin
      flags_next[0] = third_or_incoming;
      flags_next[1] = incoming_flags;
      flags_next[2] = incoming_flags;
    end

    if (first_kept) begin
      present_next[0] = 1'b1;
      present_next[1] = buffer_present[1] || accept;
      present_next[2] = buffer_present[2] || (buffer_present[1] && accept);
      head_next       = head;
    end else if (second_kept) begin
      present_next[0] = 1'b1;
      present_next[1] = buffer_present[2] || accept;
      present_next[2] = 1'b0;
      head_next       = ring_next(head);
    end else begin
      present_next[0] = buffer_present[2] || accept;
      present_next[1] = 1'b0;
      present_next[2] = 1'b0;
      head_next       = buffer_present[2] ? ring_next(ring_next(head)) : write_place;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buffer_present <= '0;
      head           <= '0;
      stopped        <= 1'b0;
    end else if (clear) begin
      buffer_present <= '0;
      stopped        <= 1'b0;
    end else begin
      buffer_present <= present_next;
      head           <= head_next;
      if (advance && stop) stopped <= 1'b1;
    end
  end

  // flags and payload, not reset
  always_ff @(posedge clk) begin
    buffer_flags <= flags_next;
    for (int place = 0; place < Places; place++) begin
      if (accept && (write_place == place_t'(place))) storage[place] <= incoming_payload;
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
