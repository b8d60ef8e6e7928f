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
    logic [Halfwords-1:0]       start;
    logic [Halfwords-1:0]       record;
    logic                       tail;
    logic                       open;
    logic [OFFSET_BITS-1:0]     low;
    vaddr_t                     pc;
    ftq_idx_t                   ftq;
    logic                       cut;
    vaddr_t                     target;
    logic                       fault;
    exc_cause_e                 cause;
    logic                       has_branch;
  } view_t;

  // What the pick reads, kept in window order. The start bits mark the first halfword of every
  // instruction not yet taken, found when the packet arrives. Tail marks a last instruction that is
  // wide and begins on the last live halfword, and open a packet with any live halfword.
  typedef struct packed {
    logic [Halfwords-1:0] start;
    logic [Halfwords-1:0] record;
    logic                 tail;
    logic                 open;
    logic                 cut;
    logic                 fault;
  } flags_t;

  // the rest of a packet, stored once in the place it is written to
  typedef struct packed {
    logic [Halfwords-1:0][15:0] data;
    logic [OFFSET_BITS-1:0]     low;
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

  // the upper half of a straddler is read only from the second packet
  /* verilator lint_off UNUSEDSIGNAL */
  view_t first;
  /* verilator lint_on UNUSEDSIGNAL */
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
  logic straddle_in;

  // group result
  logic first_done;
  logic second_done;
  logic stop;

  // bits at or above the lowest set bit, and at or below the highest, in log depth
  function automatic logic [Halfwords-1:0] upward(logic [Halfwords-1:0] mask);
    logic [Halfwords-1:0] reach;
    reach = mask;
    for (int shift = 1; shift < Halfwords; shift = shift * 2) reach = reach | (reach << shift);
    return reach;
  endfunction

  function automatic logic [Halfwords-1:0] downward(logic [Halfwords-1:0] mask);
    logic [Halfwords-1:0] reach;
    reach = mask;
    for (int shift = 1; shift < Halfwords; shift = shift * 2) reach = reach | (reach >> shift);
    return reach;
  endfunction

  // lowest and highest set bit, one-hot
  function automatic logic [Halfwords-1:0] lowest(logic [Halfwords-1:0] mask);
    return mask & ~(upward(mask) << 1);
  endfunction

  function automatic logic [Halfwords-1:0] highest(logic [Halfwords-1:0] mask);
    return mask & ~(downward(mask) >> 1);
  endfunction

  // set bits counted up to five, as a thermometer (bit k: more than k)
  typedef logic [4:0] count_t;

  function automatic count_t add_counts(count_t a, count_t b);
    count_t sum;
    for (int k = 0; k < 5; k++) begin
      sum[k] = a[k] || b[k];
      for (int i = 0; i < k; i++) sum[k] = sum[k] || (a[i] && b[k-1-i]);
    end
    return sum;
  endfunction

  function automatic count_t count(logic [Halfwords-1:0] mask);
    count_t node[Halfwords];
    for (int h = 0; h < Halfwords; h++) node[h] = {4'b0, mask[h]};
    for (int width = Halfwords / 2; width >= 1; width = width / 2) begin
      for (int k = 0; k < width; k++) node[k] = add_counts(node[2*k], node[2*k+1]);
    end
    return node[0];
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

  // Whether the last packet taken ends in the first half of a wide instruction, whose upper half
  // then opens the next packet. That packet stays in the buffer until the next one arrives, since
  // the pick waits for the upper half, so a buffer that empties leaves this clear.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) straddle_in <= 1'b0;
    else if (accept) straddle_in <= incoming_flags.tail && !incoming_flags.cut;
  end

  // Instruction starts, from the first fetched halfword or the one after a straddling upper half.
  // They are found from the fetched halfwords alone and masked by the live ones afterwards, so the
  // walk does not wait for the prediction. A faulting packet starts at its only live halfword.
  always_comb begin
    logic [Halfwords-1:0] low_hot;
    logic [Halfwords-1:0] begin_hot;
    logic [Halfwords-1:0] boundary;
    logic [Halfwords-1:0] wide;
    logic begun;
    logic upper;

    low_hot   = lowest(packet.halfword_valid);
    begin_hot = straddle_in ? (low_hot << 1) : low_hot;
    for (int h = 0; h < Halfwords; h++) begin
      wide[h]                  = (packet.data[h][1:0] == 2'b11);
      incoming_flags.record[h] = raw_takes_record({16'b0, packet.data[h]});
    end
    // every halfword past the beginning starts an instruction unless it is the upper half of one
    begun = 1'b0;
    upper = 1'b0;
    for (int h = 0; h < Halfwords; h++) begin
      boundary[h] = begin_hot[h] || (begun && !upper);
      upper       = boundary[h] && wide[h];
      begun       = begun || begin_hot[h];
    end

    incoming_flags.start = packet.fault_valid ? incoming_live : (boundary & incoming_live);
    incoming_flags.tail  = !packet.fault_valid &&
        |(boundary & wide & highest(incoming_live));
    incoming_flags.open  = |incoming_live;
    incoming_flags.cut   = pred_taken && !packet.fault_valid;
    incoming_flags.fault = packet.fault_valid;

    incoming_payload.data       = packet.data;
    incoming_payload.low        = encode(lowest(incoming_live));
    incoming_payload.pc         = packet.pc;
    incoming_payload.ftq        = packet.ftq;
    incoming_payload.target     = pred_target;
    incoming_payload.cause      = packet.fault_cause;
    incoming_payload.has_branch = incoming_branch;
  end

  function automatic view_t view(logic present, flags_t flags, payload_t payload);
    view_t result;
    result.present    = present;
    result.start      = flags.start;
    result.record     = flags.record;
    result.tail       = flags.tail;
    result.open       = flags.open;
    result.cut        = flags.cut;
    result.fault      = flags.fault;
    result.data       = payload.data;
    result.low        = payload.low;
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

  // The next start after a one-hot start is the next halfword, or the one after it when the next
  // is the upper half of a wide instruction. Starts run without a gap to the last live halfword.
  function automatic logic [Halfwords-1:0] next_start(logic [Halfwords-1:0] hot,
                                                      logic [Halfwords-1:0] starts);
    return starts & ((hot << 1) | ((hot << 2) & ~(starts << 1)));
  endfunction

  // the first four starts of each packet
  logic [Halfwords-1:0] first_starts;
  logic [Halfwords-1:0] second_starts;
  logic [DECODE_WIDTH-1:0][Halfwords-1:0] first_rank;
  logic [DECODE_WIDTH-1:0][Halfwords-1:0] second_rank;
  logic [DECODE_WIDTH-1:0] in_first;
  logic [1:0][Halfwords-1:0] window_last;
  count_t first_count;
  count_t second_count;
  logic second_open;
  logic second_lone;
  logic [15:0] second_low_half;

  always_comb begin
    logic [Halfwords-1:0] first_walk;
    logic [Halfwords-1:0] second_walk;
    first_starts  = first.start;
    second_starts = second.present ? second.start : '0;
    first_walk    = lowest(first_starts);
    second_walk   = lowest(second_starts);
    for (int i = 0; i < DECODE_WIDTH; i++) begin
      first_rank[i]  = first_walk;
      first_walk     = next_start(first_walk, first_starts);
      second_rank[i] = second_walk;
      second_walk    = next_start(second_walk, second_starts);
      in_first[i]    = |first_rank[i];
    end
    window_last[0]  = highest(first_starts);
    window_last[1]  = highest(second_starts);
    first_count     = count(first_starts);
    second_count    = count(second_starts);
    second_open     = second.present && second.open;
    // a packet that a straddler runs into has no start when it holds only the upper half
    second_lone     = (second_starts == '0);
    second_low_half = pick_half(Halfwords'(1) << second.low, second.data);
  end

  // Which packets the group finishes, read from the start bits and the flags of their last
  // instructions rather than from the four slots, so that the buffer update waits for no slot.
  logic go;
  logic first_stop;
  logic straddle;
  logic enter_second;
  logic second_full;
  logic [Halfwords-1:0] first_taken;
  logic [Halfwords-1:0] second_taken;

  always_comb begin
    logic first_wait;
    logic second_wait;
    logic first_record;
    logic second_record;
    logic both_fit;
    logic [Halfwords-1:0] second_limit;

    go = !stopped && first.present && (first_starts != '0);

    // a record closes the group, and a straddler without its upper half waits
    first_record  = |(first_starts & first.record & ~window_last[0]);
    second_record = |(second_starts & second.record & ~window_last[1]);
    first_wait    = first.tail && !first.cut && !first.fault && !second_open;
    second_wait   = second.tail && !second.cut && !second.fault;
    both_fit      = !(first_count[4] || second_count[4] || (first_count[3] && second_count[0]) ||
                      (first_count[2] && second_count[1]) || (first_count[1] && second_count[2]) ||
                      (first_count[0] && second_count[3]));

    first_done   = go && !first_count[4] && !first_record && !first_wait;
    first_stop   = go && first.fault || first_done && first.tail && (first.cut || second.fault);
    straddle     = first_done && first.tail && !first.cut;
    enter_second = first_done && !first_stop && !(|(window_last[0] & first.record)) &&
        !first_count[3] && !second_lone;
    second_full  = enter_second && both_fit && !second_record && !second_wait;
    second_done  = straddle && (second.fault || second_lone) || second_full;
    stop         = first_stop || second_full && (second.fault || second.tail && second.cut);

    // starts taken from a packet that stays: up to the fourth, the first record or the waiting
    // straddler
    first_taken = first_starts & ~(upward(first_rank[DECODE_WIDTH-1]) << 1) &
        ~(upward(first_starts & first.record) << 1) & ~(first_wait ? window_last[0] : '0);
    if (!go) first_taken = '0;

    if (first_count[2]) second_limit = second_rank[0];
    else if (first_count[1]) second_limit = second_rank[1];
    else second_limit = second_rank[2];
    second_taken = second_starts & ~(upward(second_limit) << 1) &
        ~(upward(second_starts & second.record) << 1) & ~(second_wait ? window_last[1] : '0);
    if (!enter_second) second_taken = '0;
  end

  // pick four
  function automatic logic [15:0] pick_window(logic [1:0][Halfwords-1:0] hot,
                                              logic [1:0][Halfwords-1:0][15:0] data);
    return pick_half(hot[0], data[0]) | pick_half(hot[1], data[1]);
  endfunction

  always_comb begin
    logic [1:0][Halfwords-1:0] position;
    logic [1:0][Halfwords-1:0][15:0] window_data;
    logic [1:0][Halfwords-1:0] window_record;
    logic in_second;
    logic ended;
    logic wide;
    logic at_last;
    logic is_tail;
    logic record;
    logic fault;
    logic cut;
    logic [15:0] low_half;
    logic [15:0] high_half;

    window_data   = {second.data, first.data};
    window_record = {second.record, first.record};
    slots         = '0;
    ended         = !go;

    for (int i = 0; i < DECODE_WIDTH; i++) begin
      // slot i lies in the second packet once the first has no start left for it
      in_second   = (i > 0) && !in_first[i];
      position[0] = first_rank[i];
      position[1] = '0;
      for (int j = 1; j <= i; j++) begin
        if (in_first[j-1] && !in_first[j]) position[1] = second_rank[i-j];
      end
      if (position == '0) ended = 1'b1;

      record    = |(position & window_record);
      at_last   = |(position & window_last);
      fault     = in_second ? second.fault : first.fault;
      cut       = in_second ? second.cut : first.cut;
      is_tail   = at_last && (in_second ? second.tail : first.tail);
      low_half  = pick_window(position, window_data);
      high_half = pick_window(position << 1, window_data);
      wide      = (low_half[1:0] == 2'b11);

      // The fields follow the position alone and the valid bit the group, since nothing reads
      // the fields of a slot that is not valid.
      slots[i].start_second = in_second;
      slots[i].start_offset = encode(position[0] | position[1]);
      slots[i].end_second   = in_second;
      slots[i].ftq          = in_second ? second.ftq : first.ftq;
      slots[i].end_offset   = slots[i].start_offset;

      if (fault) begin
        // a faulting packet gives one macro-op at its start
        slots[i].valid       = !ended;
        slots[i].fault.valid = 1'b1;
        slots[i].fault.cause = in_second ? second.cause : first.cause;
        ended                = 1'b1;
      end else if (!is_tail) begin
        slots[i].valid = !ended;
        slots[i].raw   = wide ? {high_half, low_half} : {16'b0, low_half};
        slots[i].rvc   = !wide;
        slots[i].exit  = cut && at_last;
        if (wide) slots[i].end_offset = slots[i].start_offset + 1'b1;
      end else if (cut) begin
        // predicted exit on the first half of a wide instruction
        slots[i].valid = !ended;
        slots[i].cut   = 1'b1;
        slots[i].raw   = {16'b0, low_half};
        ended          = 1'b1;
      end else if (!in_second && second_open) begin
        // straddle into the next block
        slots[i].valid      = !ended;
        slots[i].ftq        = second.ftq;
        slots[i].end_second = 1'b1;
        if (second.fault) begin
          slots[i].raw              = {16'b0, low_half};
          slots[i].fault.valid      = 1'b1;
          slots[i].fault.cause      = second.cause;
          slots[i].fault.tval_upper = 1'b1;
          ended                     = 1'b1;
        end else begin
          slots[i].raw        = {second_low_half, low_half};
          slots[i].end_offset = second.low;
          slots[i].exit       = second.cut && second_lone;
        end
      end else begin
        // wait for the rest of a straddling instruction
        ended = 1'b1;
      end

      // a branch record closes the group
      if (!slots[i].cut && !slots[i].fault.valid && record) begin
        ended = 1'b1;
      end
    end
  end

  // buffer update: what the group left, then the packet taken this cycle
  function automatic flags_t with_start(flags_t flags, logic [Halfwords-1:0] start);
    flags_t result;
    result       = flags;
    result.start = start;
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
    first_left  = first.start;
    second_left = second.start;
    first_kept  = first.present;
    second_kept = second.present;
    if (advance) begin
      first_left  = first.start & ~first_taken;
      second_left = second.start & ~second_taken;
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
      flags_next[0] = with_start(buffer_flags[0], first_left);
      flags_next[1] = second_or_incoming;
      flags_next[2] = third_or_incoming;
    end else if (second_kept) begin
      flags_next[0] = with_start(buffer_flags[1], second_left);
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
