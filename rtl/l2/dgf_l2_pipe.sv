module dgf_l2_pipe
  import dgf_pkg::*;
  import dgf_l2_pkg::*;
#(
    parameter int SETS = 1024,
    localparam int SetWidth = $clog2(SETS),
    localparam int IndexWidth = SetWidth + L2WayWidth
) (
    input logic                clk,
    input logic                rst_n,
    input logic                walking,
    input logic [SetWidth-1:0] walk_set,

    // requester ports, icache first
    input  logic      [L2Ports-1:0]                  port_valid,
    input  mem_kind_e [L2Ports-1:0]                  port_kind,
    input  paddr_t    [L2Ports-1:0]                  port_addr,
    input  logic      [L2Ports-1:0][L2_REQ_ID_W-1:0] port_id,
    input  mem_size_e [L2Ports-1:0]                  port_size,
    output logic      [L2Ports-1:0]                  port_ready,

    // miss registers
    input l2_mshr_state_e [L2_MSHRS-1:0]                  mshr_state,
    input l2_line_t       [L2_MSHRS-1:0]                  mshr_line,
    input l2_way_t        [L2_MSHRS-1:0]                  mshr_way,
    input logic           [L2_MSHRS-1:0]                  mshr_port,
    input logic           [L2_MSHRS-1:0][L2_REQ_ID_W-1:0] mshr_req_id,
    input logic           [L2_MSHRS-1:0]                  mshr_prefetch,
    input logic           [L2_MSHRS-1:0]                  mshr_error,
    input logic                                           mshr_free_any,
    input logic                                           prefetch_room,

    // write-backs and uncached accesses
    input logic                                 wb_busy,
    input logic     [WritebackSlots-1:0]        slot_busy,
    input l2_line_t [WritebackSlots-1:0]        slot_line,
    input logic                                 uc_read_busy,
    input logic                                 uc_write_full,
    input logic                                 uc_write_outstanding,

    // fill buffer
    input logic [L2_MSHRS-1:0] buffer_answered,
    input logic [L2_MSHRS-1:0] buffer_release,
    input logic                buffer_hold_pipe,
    input logic                buffer_job_active,
    input logic                buffer_job_port,
    input logic [BeatWidth-1:0] buffer_job_beat,
    input logic                buffer_answer_valid,
    input logic                buffer_answer_port,

    // responses already under way
    input logic [L2Ports-1:0] gap_ok,
    input logic               hold_valid,
    input logic               hold_port,
    input mem_kind_e          hold_kind,

    // the lookup and its decisions
    output logic                       lookup,
    output logic                       lookup_port,
    output paddr_t                     lookup_addr,
    output logic     [L2_REQ_ID_W-1:0] lookup_id,
    output mem_size_e                  lookup_size,
    output logic                       lookup_prefetch,
    output l2_way_t                    victim_way,
    output logic                       read_miss,
    output logic                       do_fill,
    output l2_mshr_id_t                fill_mshr,
    output logic                       io_read,
    output logic                       io_write,
    output logic                       evict,
    output l2_line_t                   evict_line,
    output logic     [WritebackSlotWidth-1:0] evict_slot,
    output logic [L2Ports-1:0]         lookup_line_port,

    output logic                       respond,
    output logic                       respond_port,
    output mem_kind_e                  respond_kind,
    output logic     [L2_REQ_ID_W-1:0] respond_id,
    output logic                       respond_error,

    // fill-buffer control
    output logic        pipe_idle,
    output logic        writes_first,
    output logic        buffer_cancel,
    output l2_mshr_id_t buffered_mshr,

    // bank access in the next cycle
    output logic                  bank_valid,
    output logic                  bank_write,
    output logic [IndexWidth-1:0] bank_index
);

  localparam int TagWidth = PADDR_W - LINE_OFFSET_W - SetWidth;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [TagWidth-1:0] tag_t;

  typedef struct packed {
    logic valid;
    logic dirty;
    tag_t tag;
  } tag_entry_t;

  // each helper picks one field of a line address
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(l2_line_t line);
    return line[SetWidth+LINE_OFFSET_W-1:LINE_OFFSET_W];
  endfunction

  function automatic tag_t tag_of(l2_line_t line);
    return line[PADDR_W-1:SetWidth+LINE_OFFSET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // tag array
  logic tag_en;
  logic tag_we;
  set_t tag_addr;
  tag_entry_t [L2Ways-1:0] tag_wdata;
  tag_entry_t [L2Ways-1:0] tag_rdata;

  dgf_ram_1p #(
      .DEPTH(SETS),
      .WIDTH(L2Ways * $bits(tag_entry_t))
  ) tag_ram (
      .clk  (clk),
      .en   (tag_en),
      .we   (tag_we),
      .addr (tag_addr),
      .wdata(tag_wdata),
      .rdata(tag_rdata)
  );

  // pipe
  logic ready_q;
  logic ready_port_q;
  l2_pipe_state_e pipe_state;
  l2_op_e op_kind;
  logic op_port;
  l2_mshr_id_t op_mshr;
  logic rr_port;
  l2_way_t pending_way;
  logic lookup_line_any;
  logic lookup_line_to;
  logic fill_conflict;
  logic [L2_MSHRS-1:0] fill_ready;
  logic buffered_wait;
  logic fill_any;
  l2_mshr_id_t fill_id;
  logic [L2Ports-1:0] port_eligible;
  logic pick_port;
  logic start_fill;
  logic start_port;

  always_comb begin
    for (int p = 0; p < L2Ports; p++) begin
      port_eligible[p] = port_valid[p] && !(ready_q && (ready_port_q == 1'(p)));
    end
    for (int m = 0; m < L2_MSHRS; m++) begin
      fill_ready[m] = (mshr_state[m] == L2_MSHR_FILLED) && mshr_error[m] &&
          (mshr_prefetch[m] || gap_ok[mshr_port[m]]);
    end
  end

  assign fill_any = |fill_ready;

  always_comb begin
    fill_id = '0;
    for (int m = L2_MSHRS - 1; m >= 0; m--) begin
      if (fill_ready[m]) fill_id = l2_mshr_id_t'(m);
    end
  end

  // round robin between the two requesters
  assign pick_port = (port_eligible[rr_port]) ? rr_port : !rr_port;
  assign start_fill = (pipe_state == PIPE_IDLE) && !walking && !buffer_hold_pipe && fill_any;
  assign start_port = (pipe_state == PIPE_IDLE) && !walking && !buffer_hold_pipe && !fill_any &&
      (|port_eligible);

  // the request or fill under lookup
  mem_kind_e op_kind_q;
  paddr_t op_addr;
  logic [L2_REQ_ID_W-1:0] op_id;
  mem_size_e op_size;
  l2_line_t op_line;
  set_t op_set;
  tag_t op_tag;
  mem_kind_e op_req_kind;

  assign op_line = op_addr[PADDR_W-1:LINE_OFFSET_W];
  assign op_set = set_of(op_line);
  assign op_tag = tag_of(op_line);
  assign op_req_kind = op_kind_q;

  // lookup
  logic [L2Ways-1:0] hit_vector;
  logic hit;
  l2_way_t hit_way;
  l2_way_t pointer_way_q;
  logic victim_ok;
  logic hit_gap_ok;
  l2_way_t victim_pointer;
  logic victim_dirty;
  logic may_allocate;
  logic mshr_match;
  logic slot_match;
  logic slot_free_any;
  logic [WritebackSlotWidth-1:0] slot_free_id;

  // the searches of the miss registers and write-back slots run for both requesters in the
  // cycle a lookup starts, because only the lookup itself changes what they find; a fill
  // needs none of them
  logic [L2Ways-1:0] reserved_next;
  logic [L2Ways-1:0] reserved_lookup;
  logic [L2Ways-1:0] empty_ways;
  l2_way_t pointer_way;
  l2_line_t start_line;
  logic mshr_match_next;
  logic slot_match_next;
  logic buffered_match;
  logic buffered_match_next;
  l2_mshr_id_t buffered_mshr_next;

  always_comb begin
    slot_free_any = 1'b0;
    slot_free_id  = '0;
    for (int s = WritebackSlots - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        slot_free_any = 1'b1;
        slot_free_id  = (WritebackSlotWidth)'(s);
      end
    end
  end

  // the full-line searches run once, on the requester picked
  assign start_line = port_addr[pick_port][PADDR_W-1:LINE_OFFSET_W];

  always_comb begin
    mshr_match_next = 1'b0;
    buffered_match_next = 1'b0;
    buffered_mshr_next = '0;
    for (int m = 0; m < L2_MSHRS; m++) begin
      if ((mshr_state[m] != L2_MSHR_FREE) && (mshr_line[m] == start_line)) begin
        mshr_match_next = 1'b1;
        buffered_mshr_next = l2_mshr_id_t'(m);
        buffered_match_next = (mshr_state[m] == L2_MSHR_BUFFERED) && buffer_answered[m];
      end
    end
    slot_match_next = 1'b0;
    for (int s = 0; s < WritebackSlots; s++) begin
      if (slot_busy[s] && (slot_line[s] == start_line)) slot_match_next = 1'b1;
    end
  end

  // ways promised to fills in the set; the round-robin way is taken unless promised, else
  // the first free one. the fallback is fixed before the tags are read, which keeps the
  // tag array's row select out of the choice
  always_comb begin
    reserved_next = '0;
    for (int m = 0; m < L2_MSHRS; m++) begin
      if ((mshr_state[m] != L2_MSHR_FREE) && (set_of(mshr_line[m]) == set_of(start_line))) begin
        reserved_next[mshr_way[m]] = 1'b1;
      end
    end
    pointer_way = victim_pointer;
    if (reserved_next[victim_pointer]) begin
      for (int w = L2Ways - 1; w >= 0; w--) begin
        if (!reserved_next[w]) pointer_way = l2_way_t'(w);
      end
    end
  end

  always_ff @(posedge clk) begin
    // no miss register is freed or taken between the start and the lookup
    if (start_port) begin
      may_allocate <= mshr_free_any && (prefetch_room || (port_kind[pick_port] != MEM_PREFETCH));
      hit_gap_ok <= gap_ok[pick_port];
      mshr_match <= mshr_match_next;
      slot_match <= slot_match_next;
      buffered_match <= buffered_match_next;
      buffered_mshr <= buffered_mshr_next;
      victim_ok <= !(&reserved_next);
      reserved_lookup <= reserved_next;
      pointer_way_q <= pointer_way;
    end
  end

  always_comb begin
    for (int w = 0; w < L2Ways; w++) begin
      hit_vector[w] = tag_rdata[w].valid && (tag_rdata[w].tag == op_tag);
    end
  end

  assign hit = |hit_vector;

  // an invalid way that no fill has promised goes first, so lines are not evicted from a set
  // with room; otherwise the round-robin way. the promised ways are those found at the start,
  // which keeps the miss register search off the lookup path
  always_comb begin
    victim_way = pointer_way_q;
    for (int w = L2Ways - 1; w >= 0; w--) begin
      empty_ways[w] = !reserved_lookup[w] && !tag_rdata[w].valid;
    end
    for (int w = L2Ways - 1; w >= 0; w--) begin
      if (empty_ways[w]) victim_way = l2_way_t'(w);
    end
  end

  always_comb begin
    hit_way = '0;
    for (int w = L2Ways - 1; w >= 0; w--) begin
      if (hit_vector[w]) hit_way = l2_way_t'(w);
    end
  end

  // an empty victim is never dirty, which keeps the way choice off the accept path
  assign victim_dirty = !(|empty_ways) && tag_rdata[pointer_way_q].valid &&
      tag_rdata[pointer_way_q].dirty;

  // decisions in the lookup cycle
  logic wb_room;
  logic accept;
  logic read_hit;
  logic write_hit;
  logic write_miss;
  logic prefetch_drop;
  logic refuse;
  logic respond_banks;
  logic write_now;

  assign lookup = (pipe_state == PIPE_LOOKUP);
  // a lookup that may answer with a line, and to which requester
  assign lookup_line_any = lookup && ((op_kind == OP_FILL) || (op_kind_q == MEM_READ_LINE));
  assign lookup_line_to = (op_kind == OP_FILL) ? mshr_port[op_mshr] : op_port;
  assign lookup_line_port[0] = lookup_line_any && !lookup_line_to;
  assign lookup_line_port[1] = lookup_line_any && lookup_line_to;
  assign wb_room = !wb_busy && slot_free_any;
  // a fill answer made as this lookup started is not in the gap it was started with, so a line
  // answer to the same requester waits for a later lookup
  assign fill_conflict = (buffer_job_active && (buffer_job_port == lookup_line_to)) ||
      (buffer_answer_valid && (buffer_answer_port == lookup_line_to)) ||
      (hold_valid && (hold_kind == MEM_READ_LINE) && (hold_port == lookup_line_to));
  assign do_fill = lookup && (op_kind == OP_FILL) && !fill_conflict;

  // a job answers in the cycle after its last read, and a response that this lookup would give
  // in that cycle is refused, so the request tries again. holding the requester's starts for the
  // job's first two cycles instead cost the d-cache half its lookups while jobs ran back to back.
  // line answers are already held off by fill_conflict
  logic job_meets_lookup;
  logic job_meets_write;

  assign job_meets_lookup = buffer_job_active && (buffer_job_port == op_port) &&
      (buffer_job_beat == BeatWidth'(BEATS_PER_LINE - 2));
  assign job_meets_write = buffer_job_active && (buffer_job_port == op_port) &&
      (buffer_job_beat == BeatWidth'(BEATS_PER_LINE - 3));

  always_comb begin
    accept = 1'b0;
    read_hit = 1'b0;
    read_miss = 1'b0;
    write_hit = 1'b0;
    write_miss = 1'b0;
    io_read = 1'b0;
    io_write = 1'b0;
    prefetch_drop = 1'b0;
    if (lookup && (op_kind == OP_PORT)) begin
      case (op_req_kind)
        MEM_READ_LINE, MEM_PREFETCH:
        if (!mshr_match && !slot_match) begin
          if (hit) begin
            accept   = (hit_gap_ok && !fill_conflict) || (op_req_kind == MEM_PREFETCH);
            read_hit = accept;
          end else if (may_allocate && victim_ok && (!victim_dirty || wb_room)) begin
            accept = 1'b1;
            read_miss = 1'b1;
          end else if (op_req_kind == MEM_PREFETCH) begin
            accept = 1'b1;
            prefetch_drop = 1'b1;
          end
        end else if (op_req_kind == MEM_PREFETCH) begin
          accept = 1'b1;
          prefetch_drop = 1'b1;
        end
        // only the d-cache port writes. a write-back of a line whose fill is still buffered
        // writes the banks now, and the beats still owed to them are dropped
        MEM_WRITE_LINE:
        if (op_port && (!mshr_match || (buffered_match && hit)) && !slot_match) begin
          if (hit) begin
            accept = 1'b1;
            write_hit = 1'b1;
          end else if (victim_ok && (!victim_dirty || wb_room)) begin
            write_miss = 1'b1;
            accept = !victim_dirty;
          end
        end
        // an uncached read waits for the responses of older uncached writes
        MEM_READ_IO:
        if (!uc_read_busy && !uc_write_full && !uc_write_outstanding) begin
          accept  = 1'b1;
          io_read = 1'b1;
        end
        // a younger uncached write also waits for an older uncached read's data
        default:
        if (op_port && !uc_write_full && !uc_read_busy) begin
          accept   = 1'b1;
          io_write = 1'b1;
        end
      endcase
    end
    refuse = (job_meets_lookup && ((op_req_kind == MEM_PREFETCH) || write_hit || io_write ||
        (write_miss && !victim_dirty))) || (job_meets_write && write_miss && victim_dirty);
    if (refuse) begin
      accept = 1'b0;
      read_hit = 1'b0;
      read_miss = 1'b0;
      write_hit = 1'b0;
      write_miss = 1'b0;
      io_write = 1'b0;
      prefetch_drop = 1'b0;
    end
  end

  assign evict = (read_miss || write_miss) && victim_dirty;
  assign evict_line = {tag_rdata[pointer_way_q].tag, op_set};
  assign evict_slot = slot_free_id;
  assign buffer_cancel = write_hit && buffered_match;

  always_comb begin
    respond = 1'b0;
    respond_banks = 1'b0;
    respond_kind = op_req_kind;
    respond_error = 1'b0;
    if (do_fill) begin
      respond = !mshr_prefetch[op_mshr];
      respond_banks = !mshr_error[op_mshr];
      respond_kind = MEM_READ_LINE;
      respond_error = mshr_error[op_mshr];
    end else if (read_hit) begin
      respond = 1'b1;
      respond_banks = (op_req_kind == MEM_READ_LINE);
    end else if (read_miss) begin
      respond = (op_req_kind == MEM_PREFETCH);
    end else if (((write_hit || write_miss) && accept) || (pipe_state == PIPE_WRITE)) begin
      respond = 1'b1;
    end else if (io_write || prefetch_drop) begin
      respond = 1'b1;
    end
  end

  assign respond_port = do_fill ? mshr_port[op_mshr] : op_port;
  assign respond_id = do_fill ? mshr_req_id[op_mshr] : op_id;

  // tag port: the walk, the lookup read and its write back
  // the write data assumes the lookup goes ahead and only the write enable waits for the
  // decision, which keeps the accept logic off the wide data path. a miss makes the new line's
  // tag valid at once, because its miss register keeps every request for the line away until
  // the fill has written the banks
  always_comb begin
    tag_wdata = tag_rdata;
    if (op_kind == OP_FILL) begin
      tag_wdata[mshr_way[op_mshr]] = '{valid: !mshr_error[op_mshr], dirty: 1'b0, tag: op_tag};
    end else if (hit) begin
      tag_wdata[hit_way].dirty = 1'b1;
    end else begin
      tag_wdata[victim_way] = '{
          valid: 1'b1,
          dirty: (op_req_kind == MEM_WRITE_LINE),
          tag: op_tag
      };
    end
    tag_en   = 1'b0;
    tag_we   = 1'b0;
    tag_addr = op_set;
    if (walking) begin
      tag_en = 1'b1;
      tag_we = 1'b1;
      tag_addr = walk_set;
      tag_wdata = '0;
    end else if (start_fill || start_port) begin
      tag_en = 1'b1;
      tag_addr = start_fill ? set_of(mshr_line[fill_id]) :
          set_of(port_addr[pick_port][PADDR_W-1:LINE_OFFSET_W]);
    end else if (do_fill || read_miss || write_hit || write_miss) begin
      tag_en = 1'b1;
      tag_we = 1'b1;
    end
  end

  // the banks are read or written the cycle after the lookup decides
  assign write_now = write_hit || (write_miss && !victim_dirty);
  assign bank_valid = (do_fill && respond_banks && respond) || (read_hit && respond_banks) ||
      evict || write_now || (pipe_state == PIPE_WRITE);
  assign bank_write = write_now || (pipe_state == PIPE_WRITE);

  always_comb begin
    if (pipe_state == PIPE_WRITE) begin
      bank_index = {op_set, pending_way};
    end else if (do_fill) begin
      bank_index = {op_set, mshr_way[op_mshr]};
    end else if (hit) begin
      bank_index = {op_set, hit_way};
    end else begin
      bank_index = {op_set, victim_way};
    end
  end

  // buffered lines go to the banks ahead of new jobs when every miss register is busy, or
  // while a request waits for one of them
  assign buffered_wait = lookup && (op_kind == OP_PORT) && mshr_match && !accept && !refuse;
  assign pipe_idle = (pipe_state == PIPE_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_first <= 1'b0;
    end else begin
      writes_first <= !mshr_free_any || buffered_wait || (writes_first && !(|buffer_release));
    end
  end

  // pipe sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_state <= PIPE_IDLE;
      rr_port <= 1'b0;
      victim_pointer <= '0;
    end else begin
      case (pipe_state)
        PIPE_IDLE: if (start_fill || start_port) pipe_state <= PIPE_LOOKUP;
        PIPE_LOOKUP: pipe_state <= (write_miss && victim_dirty) ? PIPE_WRITE : PIPE_IDLE;
        default: pipe_state <= PIPE_IDLE;
      endcase
      if (lookup && (op_kind == OP_PORT) && !(write_miss && victim_dirty)) begin
        rr_port <= !op_port;
      end
      if (read_miss || write_miss) begin
        victim_pointer <= victim_pointer + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    // the lookup works from a copy of the request, which the requester holds until ready
    if (start_fill || start_port) begin
      op_kind <= start_fill ? OP_FILL : OP_PORT;
      op_port <= pick_port;
      op_mshr <= fill_id;
      op_kind_q <= port_kind[pick_port];
      op_addr <= start_fill ? {mshr_line[fill_id], 6'd0} : port_addr[pick_port];
      op_id <= port_id[pick_port];
      op_size <= port_size[pick_port];
    end
    if (write_miss) begin
      pending_way <= victim_way;
    end
  end

  assign lookup_port = op_port;
  assign lookup_addr = op_addr;
  assign lookup_id = op_id;
  assign lookup_size = op_size;
  assign lookup_prefetch = (op_req_kind == MEM_PREFETCH);
  assign fill_mshr = op_mshr;

  // ready follows the decision by a cycle, so no port input reaches a ready output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= accept || (pipe_state == PIPE_WRITE);
    end
  end

  always_ff @(posedge clk) begin
    ready_port_q <= op_port;
  end

  always_comb begin
    port_ready = '0;
    port_ready[ready_port_q] = ready_q;
  end

endmodule
