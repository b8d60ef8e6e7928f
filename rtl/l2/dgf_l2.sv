module dgf_l2
  import dgf_pkg::*;
  import dgf_l2_pkg::*;
#(
    parameter int SETS = 1024
) (
    input logic                clk,
    input logic                rst_n,
          dgf_mem_if.l2        icache,
          dgf_mem_if.l2        dcache,
          dgf_axi_if.master    axi,
          dgf_buserr_if.source buserr,
          dgf_event_if.l2      events
);

  localparam int SetWidth = $clog2(SETS);
  localparam int TagWidth = PADDR_W - LINE_OFFSET_W - SetWidth;
  localparam int DataDepth = SETS * L2Ways;
  localparam int DataMacroRows = 4;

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

  // requester ports, icache first
  logic [L2Ports-1:0] port_valid;
  mem_kind_e [L2Ports-1:0] port_kind;
  paddr_t [L2Ports-1:0] port_addr;
  logic [L2Ports-1:0][L2_REQ_ID_W-1:0] port_id;
  mem_size_e [L2Ports-1:0] port_size;
  logic [L2Ports-1:0] port_ready;

  assign port_valid = {dcache.req_valid, icache.req_valid};
  assign port_kind = {dcache.req_kind, icache.req_kind};
  assign port_addr = {dcache.req_addr, icache.req_addr};
  assign port_id = {dcache.req_id, icache.req_id};
  assign port_size = {dcache.req_size, icache.req_size};
  assign icache.req_ready = port_ready[0];
  assign dcache.req_ready = port_ready[1];

  // arrays
  logic tag_en;
  logic tag_we;
  set_t tag_addr;
  tag_entry_t [L2Ways-1:0] tag_wdata;
  tag_entry_t [L2Ways-1:0] tag_rdata;
  logic [BEATS_PER_LINE-1:0] bank_en;
  logic [BEATS_PER_LINE-1:0] bank_we;
  logic [BEATS_PER_LINE-1:0][SetWidth+L2WayWidth-1:0] bank_addr;
  beat_t [BEATS_PER_LINE-1:0] bank_wdata;
  beat_t [BEATS_PER_LINE-1:0] bank_rdata;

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

  // four rows at most puts the banks on the 2048-word macros, which keeps the read select and
  // the enable decode small at the cost of unused macro columns
  for (genvar b = 0; b < BEATS_PER_LINE; b++) begin : g_bank
    dgf_ram_1p #(
        .DEPTH   (DataDepth),
        .WIDTH   (AXI_DATA_W),
        .MAX_ROWS(DataMacroRows)
    ) data_ram (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we[b]),
        .addr (bank_addr[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // reset walk clears every tag before the first request
  logic walking;
  set_t walk_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking  <= 1'b1;
      walk_set <= '0;
    end else if (walking) begin
      walk_set <= walk_set + 1'b1;
      if (walk_set == set_t'(SETS - 1)) walking <= 1'b0;
    end
  end

  // miss status registers
  l2_mshr_state_e [L2_MSHRS-1:0] mshr_state;
  l2_line_t [L2_MSHRS-1:0] mshr_line;
  l2_way_t [L2_MSHRS-1:0] mshr_way;
  logic [L2_MSHRS-1:0] mshr_port;
  logic [L2_MSHRS-1:0][L2_REQ_ID_W-1:0] mshr_req_id;
  logic [L2_MSHRS-1:0] mshr_prefetch;
  logic [L2_MSHRS-1:0] mshr_state_busy;
  logic prefetch_room_q;
  logic may_allocate;
  logic [L2_MSHRS-1:0] mshr_error;
  logic [L2_MSHRS-1:0][BeatWidth-1:0] mshr_beat;

  // axi write-backs in flight, one id each
  logic [WritebackSlots-1:0] slot_busy;
  l2_line_t [WritebackSlots-1:0] slot_line;

  // write-back buffer and the uncached write slot
  logic wb_busy;

  logic uc_write_full;
  logic uc_write_outstanding;

  logic uc_read_busy;
  logic uc_read_port;
  logic [L2_REQ_ID_W-1:0] uc_read_id;

  logic hold_valid_q;
  logic hold_port_q;
  mem_kind_e hold_kind_q;
  logic [L2_REQ_ID_W-1:0] hold_id_q;
  logic hold_error_q;

  logic resp_valid_q;
  logic resp_port_q;
  mem_kind_e resp_kind_q;
  logic [L2_REQ_ID_W-1:0] resp_id_q;
  logic resp_error_q;
  logic uc_response_go;
  logic ar_take;
  logic ar_take_uncached;
  l2_mshr_id_t ar_mshr;
  l2_way_t pending_way;

  // pipe
  logic ready_q;
  logic ready_port_q;
  l2_pipe_state_e pipe_state;
  l2_op_e op_kind;
  logic op_port;
  l2_mshr_id_t op_mshr;
  logic rr_port;
  logic [L2Ports-1:0][2:0] line_gap;
  logic [L2Ports-1:0][2:0] line_gap_next;
  logic [L2Ports-1:0] gap_ok;
  logic lookup_line_any;
  logic lookup_line_to;
  logic [L2Ports-1:0] lookup_line_port;
  logic fill_conflict;
  logic [L2_MSHRS-1:0] fill_ready;

  // fill buffer
  logic [L2_MSHRS-1:0] buffer_answered;
  logic [L2_MSHRS-1:0] buffer_release;
  logic buffer_start;
  logic buffer_start_port;
  logic buffer_bypass;
  logic buffer_bypass_port;
  logic [L2Ports-1:0] buffer_bypass_allowed;
  logic buffer_job_active;
  logic buffer_job_port;
  logic [L2Ports-1:0] buffer_block_port;
  logic buffer_hold_pipe;
  logic [L2Ports-1:0] buffer_answer_allowed;
  logic buffer_bank_write;
  logic [BeatWidth-1:0] buffer_bank_beat;
  logic [SetWidth+L2WayWidth-1:0] buffer_bank_index;
  beat_t buffer_bank_data;
  logic buffer_answer_valid;
  logic buffer_answer_port;
  logic [L2_REQ_ID_W-1:0] buffer_answer_id;
  logic [LINE_BYTES*8-1:0] buffer_answer_data;
  logic buffer_cancel;
  logic writes_first_q;
  logic buffered_wait;
  logic fill_any;
  l2_mshr_id_t fill_id;
  logic [L2Ports-1:0] port_eligible;
  logic pick_port;
  logic start_fill;
  logic start_port;

  always_comb begin
    for (int p = 0; p < L2Ports; p++) begin
      port_eligible[p] = port_valid[p] && !(ready_q && (ready_port_q == 1'(p))) &&
          !buffer_block_port[p];
    end
    for (int m = 0; m < L2_MSHRS; m++) begin
      fill_ready[m] = (mshr_state[m] == L2_MSHR_FILLED) && mshr_error[m] &&
          (mshr_prefetch[m] || gap_ok[mshr_port[m]]) && !buffer_block_port[mshr_port[m]];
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
  l2_way_t victim_way;
  l2_way_t victim_pointer;
  logic victim_dirty;
  logic mshr_match;
  logic slot_match;
  logic mshr_free_any;
  l2_mshr_id_t mshr_free_id;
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
  l2_mshr_id_t buffered_mshr;
  l2_mshr_id_t buffered_mshr_next;

  always_comb begin
    mshr_free_any = 1'b0;
    mshr_free_id  = '0;
    for (int m = L2_MSHRS - 1; m >= 0; m--) begin
      mshr_state_busy[m] = (mshr_state[m] != L2_MSHR_FREE);
      if (mshr_state[m] == L2_MSHR_FREE) begin
        mshr_free_any = 1'b1;
        mshr_free_id  = l2_mshr_id_t'(m);
      end
    end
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
      may_allocate <= mshr_free_any && (prefetch_room_q || (port_kind[pick_port] != MEM_PREFETCH));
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
  logic lookup;
  logic wb_room;
  logic accept;
  logic do_fill;
  logic read_hit;
  logic read_miss;
  logic write_hit;
  logic write_miss;
  logic io_read;
  logic io_write;
  logic prefetch_drop;
  logic evict;
  logic respond;
  logic respond_banks;
  mem_kind_e respond_kind;
  logic respond_error;

  assign lookup = (pipe_state == PIPE_LOOKUP);
  // a lookup that may answer with a line, and to which requester
  assign lookup_line_any = lookup && ((op_kind == OP_FILL) || (op_kind_q == MEM_READ_LINE));
  assign lookup_line_to = (op_kind == OP_FILL) ? mshr_port[op_mshr] : op_port;
  assign wb_room = !wb_busy && slot_free_any;
  // a fill answer made as this lookup started is not in the gap it was started with, so a line
  // answer to the same requester waits for a later lookup
  assign fill_conflict = (buffer_job_active && (buffer_job_port == lookup_line_to)) ||
      (buffer_answer_valid && (buffer_answer_port == lookup_line_to)) ||
      (hold_valid_q && (hold_kind_q == MEM_READ_LINE) && (hold_port_q == lookup_line_to));
  assign do_fill = lookup && (op_kind == OP_FILL) && !fill_conflict;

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
  end

  assign evict = (read_miss || write_miss) && victim_dirty;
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

  // banks: the pipe first, fill-buffer beats in the other cycles
  l2_mshr_id_t arrive_mshr;
  logic arrive;
  logic arrive_uncached;
  logic arrive_last;
  logic arrive_line_error;
  logic uc_beat_valid;
  beat_t uc_beat_data;
  logic uc_beat_error;
  logic pipe_banks;
  logic write_now;
  logic bank_valid_q;
  logic [BEATS_PER_LINE-1:0] bank_pipe_q;
  logic bank_write_q;
  logic [SetWidth+L2WayWidth-1:0] bank_index_q;
  logic [L2_MSHRS-1:0][SetWidth+L2WayWidth-1:0] mshr_index;

  // beats of one id arrive in order, so the miss register's beat count places each one
  assign arrive_mshr = axi.rid[L2MshrWidth-1:0];
  assign arrive = axi.rvalid && axi.rready;
  assign arrive_uncached = (axi.rid == AXI_UNCACHED_ID);
  assign arrive_last = (mshr_beat[arrive_mshr] == BeatWidth'(BEATS_PER_LINE - 1));
  assign arrive_line_error = mshr_error[arrive_mshr] || (axi.rresp != AXI_RESP_OKAY);
  // the banks are read or written the cycle after the lookup decides, from registers
  assign write_now = write_hit || (write_miss && !victim_dirty);
  assign pipe_banks = (do_fill && respond_banks && respond) || (read_hit && respond_banks) ||
      evict || write_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_valid_q <= 1'b0;
      bank_pipe_q  <= '0;
      bank_write_q <= 1'b0;
    end else begin
      bank_valid_q <= pipe_banks || (pipe_state == PIPE_WRITE);
      bank_pipe_q  <= {BEATS_PER_LINE{pipe_banks || (pipe_state == PIPE_WRITE)}};
      bank_write_q <= write_now || (pipe_state == PIPE_WRITE);
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_state == PIPE_WRITE) begin
      bank_index_q <= {op_set, pending_way};
    end else if (do_fill) begin
      bank_index_q <= {op_set, mshr_way[op_mshr]};
    end else if (hit) begin
      bank_index_q <= {op_set, hit_way};
    end else begin
      bank_index_q <= {op_set, victim_way};
    end
  end

  // a bank's address and data follow the buffer's beat whenever the pipe leaves the banks
  // alone, and only the enable waits for the beat's bank. each bank selects on its own copy of
  // the pipe's flag, which splits the fan-out to the macro pins
  always_comb begin
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      bank_en[b] = bank_pipe_q[b] || (buffer_bank_write && (buffer_bank_beat == BeatWidth'(b)));
      bank_we[b] = bank_write_q;
      bank_addr[b] = bank_index_q;
      bank_wdata[b] = dcache.req_data[b*AXI_DATA_W+:AXI_DATA_W];
      if (!bank_pipe_q[b]) begin
        bank_we[b] = 1'b1;
        bank_addr[b] = buffer_bank_index;
        bank_wdata[b] = buffer_bank_data;
      end
    end
  end

  always_comb begin
    for (int m = 0; m < L2_MSHRS; m++) begin
      mshr_index[m] = {set_of(mshr_line[m]), mshr_way[m]};
    end
  end

  // a line answer needs exactly four cycles since the last one to the same requester, and no
  // pipe response may meet it
  always_comb begin
    for (int p = 0; p < L2Ports; p++) begin
      buffer_answer_allowed[p] = !walking && (line_gap[p] <= 3'd4) && !lookup_line_port[p];
      buffer_bypass_allowed[p] = (line_gap[p] == '0) && !lookup_line_port[p] &&
          !(hold_valid_q && (hold_port_q == 1'(p)));
    end
  end

  assign lookup_line_port[0] = lookup_line_any && !lookup_line_to;
  assign lookup_line_port[1] = lookup_line_any && lookup_line_to;

  dgf_l2_fill #(
      .INDEX_W(SetWidth + L2WayWidth)
  ) fill_buffer (
      .clk             (clk),
      .rst_n           (rst_n),
      .beat_valid      (arrive && !arrive_uncached),
      .beat_mshr       (arrive_mshr),
      .beat_number     (mshr_beat[arrive_mshr]),
      .beat_data       (axi.rdata),
      .beat_answer     (!mshr_prefetch[arrive_mshr]),
      .line_done       (arrive && !arrive_uncached && arrive_last && !arrive_line_error),
      .line_failed     (arrive && !arrive_uncached && arrive_last && arrive_line_error),
      .mshr_index      (mshr_index),
      .mshr_port       (mshr_port),
      .mshr_req_id     (mshr_req_id),
      .banks_busy      (bank_valid_q),
      .pipe_idle       (pipe_state == PIPE_IDLE),
      .writes_first    (writes_first_q),
      .answer_allowed  (buffer_answer_allowed),
      .bypass_allowed  (buffer_bypass_allowed),
      .cancel_valid    (buffer_cancel),
      .cancel_mshr     (buffered_mshr),
      .answered        (buffer_answered),
      .release_mshr    (buffer_release),
      .start_valid     (buffer_start),
      .start_port      (buffer_start_port),
      .bypass_start    (buffer_bypass),
      .bypass_port     (buffer_bypass_port),
      .job_active      (buffer_job_active),
      .job_port        (buffer_job_port),
      .block_port      (buffer_block_port),
      .hold_pipe       (buffer_hold_pipe),
      .bank_write      (buffer_bank_write),
      .bank_write_beat (buffer_bank_beat),
      .bank_write_index(buffer_bank_index),
      .bank_write_data (buffer_bank_data),
      .answer_valid    (buffer_answer_valid),
      .answer_port     (buffer_answer_port),
      .answer_id       (buffer_answer_id),
      .answer_data     (buffer_answer_data)
  );

  // buffered lines go to the banks ahead of new jobs when every miss register is busy, or
  // while a request waits for one of them

  assign buffered_wait = lookup && (op_kind == OP_PORT) && mshr_match && !accept;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_first_q <= 1'b0;
    end else begin
      writes_first_q <= !mshr_free_any || buffered_wait || (writes_first_q && !(|buffer_release));
    end
  end

  // an uncached beat waits here for its requester's response cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_beat_valid <= 1'b0;
    end else if (arrive && arrive_uncached) begin
      uc_beat_valid <= 1'b1;
    end else if (uc_response_go) begin
      uc_beat_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive && arrive_uncached) begin
      uc_beat_data  <= axi.rdata;
      uc_beat_error <= (axi.rresp != AXI_RESP_OKAY);
    end
  end

  assign axi.rready = !walking && !uc_beat_valid;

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

  // miss status registers and fill beats
  logic l2_miss_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_state <= '{default: L2_MSHR_FREE};
      l2_miss_q  <= 1'b0;
    end else begin
      l2_miss_q <= read_miss;
      if (read_miss) begin
        mshr_state[mshr_free_id] <= L2_MSHR_SEND;
      end
      if (ar_take && !ar_take_uncached) begin
        mshr_state[ar_mshr] <= L2_MSHR_WAIT;
      end
      // only a failed fill goes through the pipe, to drop its tag and answer with the error
      if (arrive && !arrive_uncached && arrive_last) begin
        mshr_state[arrive_mshr] <= arrive_line_error ? L2_MSHR_FILLED : L2_MSHR_BUFFERED;
      end
      if (do_fill) begin
        mshr_state[op_mshr] <= L2_MSHR_FREE;
      end
      for (int m = 0; m < L2_MSHRS; m++) begin
        if (buffer_release[m]) mshr_state[m] <= L2_MSHR_FREE;
      end
    end
  end

  // a free register takes the fields of every lookup; only its state says whether it holds them.
  // with none free the fields are left alone, because a held fill still reads its own
  always_ff @(posedge clk) begin
    if (lookup && mshr_free_any) begin
      mshr_line[mshr_free_id] <= op_line;
      mshr_way[mshr_free_id] <= victim_way;
      mshr_port[mshr_free_id] <= op_port;
      mshr_req_id[mshr_free_id] <= op_id;
      mshr_prefetch[mshr_free_id] <= (op_req_kind == MEM_PREFETCH);
      mshr_error[mshr_free_id] <= 1'b0;
      mshr_beat[mshr_free_id] <= '0;
    end
    if (arrive && !arrive_uncached) begin
      mshr_beat[arrive_mshr]  <= mshr_beat[arrive_mshr] + 1'b1;
      mshr_error[arrive_mshr] <= mshr_error[arrive_mshr] || (axi.rresp != AXI_RESP_OKAY);
    end
  end

  assign events.l2_miss = l2_miss_q;

  // a prefetch never takes the last few miss registers, which stay for demand
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch_room_q <= 1'b0;
    end else begin
      prefetch_room_q <= ($countones(mshr_state_busy) <= L2_MSHRS - L2PrefetchReserve);
    end
  end

  // read addresses and the uncached read
  logic [L2_MSHRS-1:0] mshr_send;

  always_comb begin
    for (int m = 0; m < L2_MSHRS; m++) begin
      mshr_send[m] = (mshr_state[m] == L2_MSHR_SEND);
    end
  end

  dgf_l2_reader reader (
      .clk             (clk),
      .rst_n           (rst_n),
      .walking         (walking),
      .mshr_send       (mshr_send),
      .mshr_line       (mshr_line),
      .io_read         (io_read),
      .io_port         (op_port),
      .io_id           (op_id),
      .io_addr         (op_addr),
      .io_size         (op_size),
      .uc_response_go  (uc_response_go),
      .ar_take         (ar_take),
      .ar_take_uncached(ar_take_uncached),
      .ar_mshr         (ar_mshr),
      .uc_read_busy    (uc_read_busy),
      .uc_read_port    (uc_read_port),
      .uc_read_id      (uc_read_id),
      .arvalid         (axi.arvalid),
      .arready         (axi.arready),
      .arid            (axi.arid),
      .araddr          (axi.araddr),
      .arlen           (axi.arlen),
      .arsize          (axi.arsize),
      .arcache         (axi.arcache)
  );

  assign axi.arburst = AXI_BURST_INCR;
  assign axi.arlock  = 1'b0;
  assign axi.arprot  = AxiProt;

  // uncached writes
  logic [BeatWidth-1:0] uc_lane;

  assign uc_lane = op_addr[LINE_OFFSET_W-1:4];

  // responses: the pipe's own go out two cycles after the lookup, after the request's
  // ready, and an uncached read's in any cycle its requester has no other response
  assign uc_response_go = uc_beat_valid &&
      !(resp_valid_q && (resp_port_q == uc_read_port)) &&
      !(buffer_answer_valid && (buffer_answer_port == uc_read_port));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      resp_valid_q <= 1'b0;
      line_gap <= '0;
      gap_ok <= '1;
    end else begin
      hold_valid_q <= respond;
      resp_valid_q <= hold_valid_q;
      line_gap <= line_gap_next;
      for (int p = 0; p < L2Ports; p++) begin
        gap_ok[p] <= (line_gap_next[p] <= 3'(LineResponseGap - 2));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < L2Ports; p++) begin
      line_gap_next[p] = (line_gap[p] != '0) ? line_gap[p] - 1'b1 : '0;
    end
    if (respond && (respond_kind == MEM_READ_LINE)) begin
      line_gap_next[do_fill?mshr_port[op_mshr] : op_port] = 3'(LineResponseGap);
    end
    // a bypass answer leaves in the next cycle and a job's five cycles after its start, so
    // the job's claim covers the wait
    if (buffer_bypass) begin
      line_gap_next[buffer_bypass_port] = 3'(LineResponseGap);
    end
    if (buffer_start) begin
      line_gap_next[buffer_start_port] = 3'(LineResponseGap + 3);
    end
  end

  always_ff @(posedge clk) begin
    if (respond) begin
      hold_port_q  <= do_fill ? mshr_port[op_mshr] : op_port;
      hold_kind_q  <= respond_kind;
      hold_id_q    <= do_fill ? mshr_req_id[op_mshr] : op_id;
      hold_error_q <= respond_error;
    end
    resp_port_q  <= hold_port_q;
    resp_kind_q  <= hold_kind_q;
    resp_id_q    <= hold_id_q;
    resp_error_q <= hold_error_q;
  end

  logic [L2Ports-1:0] out_valid;
  mem_kind_e [L2Ports-1:0] out_kind;
  logic [L2Ports-1:0][L2_REQ_ID_W-1:0] out_id;
  logic [L2Ports-1:0] out_error;
  logic [L2Ports-1:0][LINE_BYTES*8-1:0] out_data;

  always_comb begin
    out_valid = '0;
    out_kind = '{default: MEM_READ_IO};
    out_id = '{default: uc_read_id};
    out_error = '{default: uc_beat_error};
    if (uc_response_go) begin
      out_valid[uc_read_port] = 1'b1;
    end
    if (resp_valid_q) begin
      out_valid[resp_port_q] = 1'b1;
      out_kind[resp_port_q] = resp_kind_q;
      out_id[resp_port_q] = resp_id_q;
      out_error[resp_port_q] = resp_error_q;
    end
    if (buffer_answer_valid) begin
      out_valid[buffer_answer_port] = 1'b1;
      out_kind[buffer_answer_port] = MEM_READ_LINE;
      out_id[buffer_answer_port] = buffer_answer_id;
      out_error[buffer_answer_port] = 1'b0;
    end
    // the i-cache makes no uncached reads, so only the d-cache's data can come from a beat
    out_data[0] = (buffer_answer_valid && !buffer_answer_port) ? buffer_answer_data : bank_rdata;
    out_data[1] = (buffer_answer_valid && buffer_answer_port) ? buffer_answer_data :
        (resp_valid_q && resp_port_q) ? bank_rdata : {BEATS_PER_LINE{uc_beat_data}};
  end

  assign icache.resp_valid = out_valid[0];
  assign icache.resp_kind = out_kind[0];
  assign icache.resp_id = out_id[0];
  assign icache.resp_error = out_error[0];
  assign icache.resp_data = out_data[0];
  assign dcache.resp_valid = out_valid[1];
  assign dcache.resp_kind = out_kind[1];
  assign dcache.resp_id = out_id[1];
  assign dcache.resp_error = out_error[1];
  assign dcache.resp_data = out_data[1];

  // axi writes and their responses
  dgf_l2_writer writer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .walking             (walking),
      .evict               (evict),
      .evict_candidate     (lookup),
      .evict_line          ({tag_rdata[pointer_way_q].tag, op_set}),
      .evict_slot          (slot_free_id),
      .line_data           (bank_rdata),
      .io_write            (io_write),
      .io_addr             (op_addr),
      .io_size             (op_size),
      .io_data             ({(AXI_DATA_W / XLEN) {dcache.req_data[XLEN-1:0]}}),
      .io_strobes          (dcache.req_mask[uc_lane*AXI_STRB_W+:AXI_STRB_W]),
      .wb_busy             (wb_busy),
      .slot_busy           (slot_busy),
      .slot_line           (slot_line),
      .uc_write_full       (uc_write_full),
      .uc_write_outstanding(uc_write_outstanding),
      .awid                (axi.awid),
      .awaddr              (axi.awaddr),
      .awlen               (axi.awlen),
      .awsize              (axi.awsize),
      .awcache             (axi.awcache),
      .awvalid             (axi.awvalid),
      .awready             (axi.awready),
      .wdata               (axi.wdata),
      .wstrb               (axi.wstrb),
      .wlast               (axi.wlast),
      .wvalid              (axi.wvalid),
      .wready              (axi.wready),
      .bid                 (axi.bid),
      .bresp               (axi.bresp),
      .bvalid              (axi.bvalid),
      .bready              (axi.bready),
      .buserr              (buserr)
  );

  assign axi.awburst = AXI_BURST_INCR;
  assign axi.awlock  = 1'b0;
  assign axi.awprot  = AxiProt;

endmodule
