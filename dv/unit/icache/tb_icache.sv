module tb_icache #(
    parameter int unsigned RANDOM_CYCLES = 24000
);
  import dgf_pkg::*;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  dgf_ftq_if ftq ();
  dgf_packet_if packet ();
  dgf_mem_if mem ();
  dgf_tlb_if itlb ();
  dgf_csr_if csr ();
  dgf_fence_if fence ();
  dgf_event_if events ();

  dgf_icache dut (
      .clk   (clk),
      .rst_n (rst_n),
      .ftq   (ftq.icache),
      .packet(packet.icache),
      .mem   (mem.l1),
      .itlb  (itlb.tlb),
      .csr   (csr.sink),
      .fence (fence.icache),
      .events(events.icache)
  );

  int unsigned errors = 0;
  longint unsigned cycle = 0;

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // address map and memory image
  localparam logic [PPN_W-1:0] MainPpn = 28'h80000;  // 256 KiB of code at 0x8000_0000
  localparam int unsigned MainPages = 64;
  localparam logic [PPN_W-1:0] IoPpn = 28'h10000;
  localparam int unsigned IoPages = 4;
  localparam logic [VPN_W-1:0] SupervisorVpn = 36'h4_0000;  // translated code window
  localparam int unsigned SupervisorPages = 68;

  typedef logic [PADDR_W-LINE_OFFSET_W-1:0] line_t;

  int unsigned version[line_t];
  int unsigned oldest_allowed[line_t];

  function automatic int unsigned line_version(line_t line);
    return version.exists(line) ? version[line] : 0;
  endfunction

  function automatic int unsigned line_oldest(line_t line);
    return oldest_allowed.exists(line) ? oldest_allowed[line] : 0;
  endfunction

  function automatic logic [31:0] mix32(logic [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    return x ^ (x >> 16);
  endfunction

  function automatic logic [LINE_BYTES*8-1:0] line_image(line_t line, int unsigned ver);
    logic [LINE_BYTES*8-1:0] image;
    for (int w = 0; w < LINE_BYTES / 4; w++) begin
      image[w*32+:32] = mix32(32'(line) * 32'd16 + 32'(w) + 32'(ver) * 32'h9e37_79b9);
    end
    return image;
  endfunction

  function automatic logic is_io(logic [PPN_W-1:0] ppn);
    return (ppn >= IoPpn) && (ppn < IoPpn + IoPages);
  endfunction

  function automatic logic pmp_denied(logic [PPN_W-1:0] ppn);
    return !is_io(ppn) && ((ppn % 19) == 3);
  endfunction

  function automatic logic fill_fails(line_t line);
    return (line % 37) == 5;
  endfunction

  function automatic logic page_denied(logic [VPN_W-1:0] vpn);
    return (vpn % 29) == 4;
  endfunction

  // the supervisor window maps the upper half of its pages two to one, so a physical line can
  // sit in both sets that bit 12 selects
  function automatic logic [PPN_W-1:0] map_page(logic [VPN_W-1:0] vpn);
    int unsigned k = int'(vpn - SupervisorVpn);
    if (k >= 64) return IoPpn + PPN_W'(k - 64);
    if (k >= 32) return MainPpn + PPN_W'((k - 32) / 2);
    return MainPpn + PPN_W'(k);
  endfunction

  logic translating;
  assign translating = (csr.priv != PRIV_M) && (csr.satp_mode == 4'd8);

  // what a block must give
  typedef struct {
    vaddr_t pc;
    ftq_idx_t ftq;
    logic fault;
    exc_cause_e cause;
    line_t line;
    int unsigned oldest;
  } block_t;

  function automatic block_t expect_block(vaddr_t pc, ftq_idx_t index);
    block_t b;
    logic [VPN_W-1:0] vpn;
    logic [PPN_W-1:0] ppn;
    b.pc = pc;
    b.ftq = index;
    b.fault = 1'b1;
    b.cause = EXC_INSN_ACCESS;
    b.line = '0;
    b.oldest = 0;
    vpn = pc.addr[VADDR_W-1:PAGE_OFFSET_W];
    if (pc.invalid) begin
      b.cause = translating ? EXC_INSN_PAGE : EXC_INSN_ACCESS;
      return b;
    end
    if (translating) begin
      if ((vpn < SupervisorVpn) || (vpn >= SupervisorVpn + SupervisorPages) || page_denied(
              vpn
          )) begin
        b.cause = EXC_INSN_PAGE;
        return b;
      end
      ppn = map_page(vpn);
    end else begin
      if (vpn >= (1 << PPN_W)) return b;
      ppn = vpn[PPN_W-1:0];
    end
    b.line = {ppn, pc.addr[PAGE_OFFSET_W-1:LINE_OFFSET_W]};
    if (pmp_denied(ppn) || is_io(ppn) || fill_fails(b.line)) return b;
    b.fault  = 1'b0;
    b.oldest = line_oldest(b.line);
    return b;
  endfunction

  // counters
  int unsigned blocks_sent = 0;
  int unsigned packets_checked = 0;
  int unsigned hit_packets = 0;
  int unsigned fault_packets[exc_cause_e];
  int unsigned stalled_packets = 0;
  int unsigned flushes = 0;
  int unsigned flushes_with_misses = 0;
  int unsigned fences = 0;
  int unsigned fences_with_refill = 0;
  int unsigned demand_requests = 0;
  int unsigned prefetch_requests = 0;
  int unsigned error_responses = 0;
  int unsigned both_registers_busy = 0;
  int unsigned stale_lines_checked = 0;
  int unsigned miss_events = 0;
  int unsigned walk_events = 0;
  int unsigned walks_answered = 0;
  int unsigned resets = 0;
  int unsigned demand_requests_since_reset = 0;
  int unsigned miss_events_since_reset = 0;
  logic manual = 1'b0;
  logic quiet = 1'b0;

  // l2 model
  typedef struct {
    logic [1:0] id;
    line_t line;
    int unsigned ver;
    logic error;
    longint unsigned due;
  } refill_t;

  refill_t pending[$];
  int unsigned l2_hold = 0;
  int unsigned slow_refills = 0;
  logic response_shown;
  int response_slot;

  function automatic logic [2:0] pending_ids();
    logic [2:0] ids = '0;
    foreach (pending[i]) ids[pending[i].id] = 1'b1;
    return ids;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (mem.resp_valid && response_shown) begin
        pending.delete(response_slot);
      end
      if (mem.req_valid && mem.req_ready) begin
        refill_t r;
        line_t   line;
        line = mem.req_addr[PADDR_W-1:LINE_OFFSET_W];
        if (mem.req_kind != MEM_READ_LINE) fail("refill request is not a line read");
        if (is_io(mem.req_addr[PADDR_W-1:PAGE_OFFSET_W])) fail("refill request to an i/o page");
        if (pending_ids() [mem.req_id[1:0]]) fail("refill id reused while out");
        if (mem.req_id == 2) prefetch_requests++;
        else begin
          demand_requests++;
          demand_requests_since_reset++;
        end
        r.id = mem.req_id[1:0];
        r.line = line;
        r.ver = line_version(line);
        r.error = fill_fails(line);
        r.due = cycle +
            (($urandom_range(9) == 0) ? $urandom_range(150, 60) : $urandom_range(30, 2));
        if (slow_refills != 0) begin
          r.due = cycle + 400;
          slow_refills--;
        end
        pending.push_back(r);
      end
    end
  end

  always @(negedge clk) begin
    int candidates[$];
    candidates.delete();
    mem.req_ready  = rst_n && (l2_hold == 0) && ($urandom_range(4) != 0);
    mem.resp_valid = 1'b0;
    mem.resp_kind  = MEM_READ_LINE;
    mem.resp_id    = '0;
    mem.resp_data  = '0;
    mem.resp_error = 1'b0;
    response_shown = 1'b0;
    if (l2_hold != 0) l2_hold--;
    foreach (pending[i]) if (pending[i].due <= cycle) candidates.push_back(i);
    if (rst_n && (candidates.size() != 0) && ($urandom_range(3) != 0)) begin
      response_slot  = candidates[$urandom_range(candidates.size()-1)];
      response_shown = 1'b1;
      mem.resp_valid = 1'b1;
      mem.resp_id    = L2_REQ_ID_W'(pending[response_slot].id);
      mem.resp_error = pending[response_slot].error;
      mem.resp_data  = line_image(pending[response_slot].line, pending[response_slot].ver);
      if (pending[response_slot].error) error_responses++;
    end
  end

  // mmu model
  logic walk_busy;
  int unsigned walk_timer;
  logic [VPN_W-1:0] walk_vpn;
  priv_e walk_priv;
  logic flush_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_busy <= 1'b0;
    end else if (flush_now) begin
      walk_busy <= 1'b0;
    end else if (itlb.resp_valid) begin
      walk_busy <= 1'b0;
      walks_answered++;
    end else if (itlb.req_valid && itlb.req_ready) begin
      if (walk_busy) fail("second itlb miss while one is out");
      if (itlb.req_access != ACCESS_FETCH) fail("itlb miss that is not a fetch");
      walk_busy  <= 1'b1;
      walk_timer <= $urandom_range(12, 1);
      walk_vpn   <= itlb.req_vpn;
      walk_priv  <= itlb.req_priv;
    end else if (walk_busy && (walk_timer != 0)) begin
      walk_timer <= walk_timer - 1;
    end
  end

  logic flush_request;

  always @(negedge clk) begin
    tlb_entry_t entry;
    logic translate;
    logic [PPN_W-1:0] ppn;
    itlb.req_ready         = rst_n && ($urandom_range(3) != 0);
    itlb.resp_valid        = 1'b0;
    itlb.resp_vpn          = walk_vpn;
    itlb.resp_access       = ACCESS_FETCH;
    itlb.resp_entry        = '0;
    itlb.resp_page_fault   = 1'b0;
    itlb.resp_access_fault = 1'b0;
    flush_now              = rst_n && (flush_request || (!quiet && ($urandom_range(1999) == 0)));
    itlb.flush_all         = flush_now;
    itlb.flush_vpn_valid   = 1'b0;
    itlb.flush_vpn         = '0;
    if (rst_n && walk_busy && (walk_timer == 0) && !flush_now) begin
      translate = (walk_priv != PRIV_M) && (csr.satp_mode == 4'd8);
      itlb.resp_valid = 1'b1;
      entry = '0;
      entry.identity = !translate;
      entry.x = 1'b1;
      entry.r = 1'b1;
      entry.a = 1'b1;
      entry.pmp_r = 1'b1;
      if (translate) begin
        if ((walk_vpn < SupervisorVpn) || (walk_vpn >= SupervisorVpn + SupervisorPages) ||
            page_denied(
                walk_vpn
            )) begin
          itlb.resp_page_fault = 1'b1;
        end
        ppn = map_page(walk_vpn);
      end else begin
        if (walk_vpn >= (1 << PPN_W)) itlb.resp_access_fault = 1'b1;
        ppn = walk_vpn[PPN_W-1:0];
      end
      entry.ppn = ppn;
      entry.pmp_x = !pmp_denied(ppn);
      entry.io = is_io(ppn);
      itlb.resp_entry = entry;
    end
  end

  // fetch side
  block_t expected[$];
  vaddr_t next_pc;
  ftq_idx_t next_ftq;
  logic block_pending;
  logic flush_pending;
  int unsigned send_percent = 90;
  int unsigned ready_percent = 70;
  int unsigned flush_per_mille = 15;
  logic hot_only = 1'b0;
  logic traffic = 1'b0;
  vaddr_t hot_pc[8];

  function automatic vaddr_t random_pc();
    vaddr_t pc;
    int unsigned pick = $urandom_range(99);
    pc.invalid = 1'b0;
    if (translating) begin
      pc.addr = {
        SupervisorVpn + VPN_W'($urandom_range(SupervisorPages - 1)),
        PAGE_OFFSET_W'($urandom_range(4095))
      };
      if (pick < 2) pc.invalid = 1'b1;
      else if (pick < 4) pc.addr[VADDR_W-1:PAGE_OFFSET_W] = VPN_W'($urandom_range(50, 1));
    end else begin
      pc.addr = {
        12'h0, MainPpn + PPN_W'($urandom_range(MainPages - 1)), PAGE_OFFSET_W'($urandom_range(4095))
      };
      if (pick < 2) pc.invalid = 1'b1;
      else if (pick < 4) pc.addr[VADDR_W-1:PAGE_OFFSET_W] = {8'h0, IoPpn} + $urandom_range(3);
      else if (pick < 5) pc.addr[VADDR_W-1] = 1'b1;
    end
    if (hot_only || ($urandom_range(99) < 60)) pc = hot_pc[$urandom_range(7)];
    pc.addr[0] = 1'b0;
    return pc;
  endfunction

  function automatic vaddr_t sequential(vaddr_t pc);
    vaddr_t next;
    next = pc;
    next.addr = {pc.addr[VADDR_W-1:FETCH_OFFSET_W] + 1'b1, FETCH_OFFSET_W'(0)};
    return next;
  endfunction

  task automatic pick_hot_set();
    for (int i = 0; i < 8; i++) begin
      hot_only  = 1'b0;
      hot_pc[i] = random_pc();
      if (translating) begin
        hot_pc[i].invalid = 1'b0;
        hot_pc[i].addr = {
          SupervisorVpn + VPN_W'($urandom_range(SupervisorPages - 1)),
          PAGE_OFFSET_W'($urandom_range(4095))
        };
      end else begin
        hot_pc[i].invalid = 1'b0;
        hot_pc[i].addr = {
          12'h0,
          MainPpn + PPN_W'($urandom_range(MainPages - 1)),
          PAGE_OFFSET_W'($urandom_range(4095))
        };
      end
      hot_pc[i].addr[0] = 1'b0;
    end
  endtask

  // decode side check
  task automatic check_packet();
    block_t b;
    int unsigned newest;
    logic matched;
    logic [LINE_BYTES*8-1:0] image;
    if (expected.size() == 0) begin
      fail("packet with no block outstanding");
      return;
    end
    b = expected.pop_front();
    packets_checked++;
    if ((packet.pc !== b.pc) || (packet.ftq !== b.ftq)) begin
      fail($sformatf(
           "packet pc %h ftq %0d, expected pc %h ftq %0d", packet.pc, packet.ftq, b.pc, b.ftq));
      return;
    end
    if (packet.halfword_valid !== ({FETCH_HALFWORDS{1'b1}} << b.pc.addr[FETCH_OFFSET_W-1:1]))
      fail($sformatf("halfword valid %h for pc %h", packet.halfword_valid, b.pc));
    if (packet.fault_valid !== b.fault) begin
      fail($sformatf(
           "pc %h fault %b, expected %b (cause %0d)", b.pc, packet.fault_valid, b.fault, b.cause));
      return;
    end
    if (b.fault) begin
      if (packet.fault_cause !== b.cause)
        fail($sformatf("pc %h cause %0d, expected %0d", b.pc, packet.fault_cause, b.cause));
      fault_packets[b.cause]++;
      return;
    end
    hit_packets++;
    newest  = line_version(b.line);
    matched = 1'b0;
    if (b.oldest == newest && newest != 0) stale_lines_checked++;
    for (int unsigned v = b.oldest; v <= newest; v++) begin
      logic same;
      image = line_image(b.line, v);
      same  = 1'b1;
      for (int h = 0; h < FETCH_HALFWORDS; h++) begin
        if (packet.halfword_valid[h] &&
            (packet.data[h] !== image[b.pc.addr[FETCH_OFFSET_W]*256+h*16+:16])) begin
          same = 1'b0;
        end
      end
      if (same) matched = 1'b1;
    end
    if (!matched)
      fail($sformatf("pc %h data matches no version from %0d to %0d", b.pc, b.oldest, newest));
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (packet.valid && packet.ready) check_packet();
      if (packet.valid && !packet.ready) stalled_packets++;
      if (ftq.flush) begin
        expected.delete();
        flushes++;
        if (pending_ids() [1:0] != 0) flushes_with_misses++;
      end
      if (ftq.valid && ftq.ready) begin
        expected.push_back(expect_block(ftq.pc, ftq.ftq));
        blocks_sent++;
        block_pending <= 1'b0;
        next_pc       <= sequential(ftq.pc);
        next_ftq      <= ftq.ftq + 1'b1;
      end else if (ftq.valid) begin
        block_pending <= 1'b1;
      end
      if (pending_ids() [1:0] == 2'b11) both_registers_busy++;
      if (events.icache_miss) begin
        miss_events++;
        miss_events_since_reset++;
      end
      if (events.itlb_miss) walk_events++;
    end else begin
      expected.delete();
      block_pending <= 1'b0;
    end
  end

  always @(negedge clk) begin
    packet.ready = rst_n && ($urandom_range(99) < ready_percent);
    if (manual) begin
      // a directed sequence drives the blocks
    end else if (!rst_n) begin
      ftq.flush = 1'b0;
      ftq.valid = 1'b0;
    end else if (flush_pending || (traffic && ($urandom_range(999) < flush_per_mille))) begin
      ftq.valid     = 1'b1;
      ftq.flush     = 1'b1;
      ftq.pc        = random_pc();
      ftq.ftq       = next_ftq;
      flush_pending = 1'b0;
    end else if (block_pending) begin
      ftq.valid = 1'b1;
      ftq.flush = 1'b0;
    end else if (traffic && ($urandom_range(99) < send_percent)) begin
      ftq.valid = 1'b1;
      ftq.flush = 1'b0;
      ftq.pc    = ($urandom_range(9) == 0) ? random_pc() : next_pc;
      ftq.ftq   = next_ftq;
    end else begin
      ftq.valid = 1'b0;
      ftq.flush = 1'b0;
    end
  end

  // one redirect block driven by a directed sequence, between clock edges
  task automatic redirect(vaddr_t pc);
    @(posedge clk);
    #1;
    manual        = 1'b1;
    flush_pending = 1'b0;
    ftq.valid     = 1'b1;
    ftq.flush     = 1'b1;
    ftq.pc        = pc;
    ftq.ftq       = next_ftq;
    @(posedge clk);
    #1;
    ftq.valid = 1'b0;
    ftq.flush = 1'b0;
    manual    = 1'b0;
  endtask

  // fence.i
  logic fence_start;
  logic fence_active;

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_active <= 1'b0;
    end else begin
      if (fence.icache_invalidate_done) begin
        if (!fence_active) fail("invalidate done with no request");
        fence_active <= 1'b0;
        fences++;
        // everything fetched from here on must see the newest code
        foreach (version[line]) oldest_allowed[line] = version[line];
        flush_pending <= 1'b1;
      end else if (fence_start) begin
        fence_active <= 1'b1;
        if (pending.size() != 0) fences_with_refill++;
      end
    end
  end

  always @(negedge clk) begin
    fence.icache_invalidate_request = rst_n && (fence_active || fence_start);
  end

  // code written behind the cache: new versions of some lines, old ones may stay until fence.i
  task automatic rewrite_code(int unsigned lines);
    line_t line;
    foreach (pending[i]) begin
      version[pending[i].line] = line_version(pending[i].line) + 1;
    end
    for (int i = 0; i < lines; i++) begin
      line = {MainPpn + PPN_W'($urandom_range(MainPages - 1)), 6'($urandom_range(63))};
      version[line] = line_version(line) + 1;
    end
    for (int i = 0; i < 8; i++) begin
      if (!translating) begin
        line = hot_pc[i].addr[PADDR_W-1:LINE_OFFSET_W];
        version[line] = line_version(line) + 1;
      end
    end
  endtask

  task automatic request_fence();
    @(posedge clk);
    #1 fence_start = 1'b1;
    @(posedge clk);
    #1 fence_start = 1'b0;
  endtask

  // sequences
  task automatic settle(int unsigned limit);
    int unsigned waited = 0;
    traffic = 1'b0;
    while (((expected.size() != 0) || (pending.size() != 0) || block_pending) && (waited < limit))
    begin
      @(posedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("no progress in %0d cycles", limit));
    repeat (8) @(posedge clk);
  endtask

  task automatic run(int unsigned cycles);
    traffic = 1'b1;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(posedge clk);
      if (!fence_active && ($urandom_range(2999) == 0)) begin
        if ($urandom_range(1) == 0) rewrite_code(20);
        request_fence();
      end
    end
    traffic = 1'b0;
  endtask

  task automatic reset_core(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    pending.delete();
    l2_hold = 40;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    resets++;
    demand_requests_since_reset = 0;
    miss_events_since_reset = 0;
  endtask

  task automatic set_mode(logic supervisor);
    settle(5000);
    @(negedge clk);
    csr.priv = supervisor ? PRIV_S : PRIV_M;
    csr.satp_mode = supervisor ? 4'd8 : 4'd0;
    @(posedge clk);
    #1 flush_request = 1'b1;
    @(posedge clk);
    #1 flush_request = 1'b0;
    pick_hot_set();
    flush_pending = 1'b1;
    repeat (2) @(posedge clk);
  endtask

  // a redirect to a cached block gives its packet two cycles later
  task automatic check_redirect_latency();
    vaddr_t pc;
    pc = hot_pc[0];
    for (int i = 7; i >= 0; i--) begin
      if (!expect_block(hot_pc[i], '0).fault) pc = hot_pc[i];
    end
    ready_percent = 100;
    quiet = 1'b1;
    settle(3000);
    redirect(pc);
    settle(3000);
    redirect(pc);
    @(posedge clk);
    #1;
    if (!packet.valid || (packet.pc !== pc) || packet.fault_valid)
      fail("a redirect to a cached block did not reach decode in two cycles");
    settle(3000);
    ready_percent = 70;
    quiet = 1'b0;
  endtask

  // a refill still in flight when fence.i arrives must not survive it
  task automatic check_stale_refill();
    vaddr_t pc;
    line_t line;
    int unsigned checked;
    pc.invalid = 1'b0;
    pc.addr = {12'h0, MainPpn + PPN_W'(7), 12'h340};
    for (int i = 0; i < 8; i++) begin
      if (expect_block(pc, '0).fault) pc.addr[11:6] = pc.addr[11:6] + 1'b1;
    end
    line  = pc.addr[PADDR_W-1:LINE_OFFSET_W];
    quiet = 1'b1;
    settle(3000);
    // empty the cache first, so the fetch below misses
    request_fence();
    wait (!fence_active);
    settle(3000);
    slow_refills = 2;
    redirect(pc);
    for (int i = 0; (i < 300) && (pending.size() == 0); i++) @(posedge clk);
    if (pending.size() == 0) fail("the refill for the stale-code check was not requested");
    version[line] = line_version(line) + 1;
    request_fence();
    wait (!fence_active);
    repeat (3) @(posedge clk);
    settle(3000);
    checked = stale_lines_checked;
    redirect(pc);
    settle(3000);
    if (stale_lines_checked == checked) fail("the rewritten line was not fetched after fence.i");
    quiet = 1'b0;
  endtask

  // main
  initial begin
    rst_n = 1'b0;
    ftq.valid = 1'b0;
    ftq.flush = 1'b0;
    ftq.pc = '0;
    ftq.ftq = '0;
    packet.ready = 1'b0;
    csr.priv = PRIV_M;
    csr.ls_priv = PRIV_M;
    csr.sum = 1'b0;
    csr.mxr = 1'b0;
    csr.satp_mode = 4'd0;
    csr.satp_asid = '0;
    csr.satp_ppn = '0;
    csr.adue = 1'b1;
    csr.frm = '0;
    csr.fs = '0;
    csr.pmpcfg = '0;
    csr.pmpaddr = '0;
    csr.tlb_flush = 1'b0;
    fence_start = 1'b0;
    flush_request = 1'b0;
    flush_pending = 1'b0;
    next_ftq = '0;
    pick_hot_set();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    flush_pending = 1'b1;

    // warm a small loop, then run it from the cache
    hot_only = 1'b1;
    run(3000);
    settle(5000);
    hot_only = 1'b0;
    check_redirect_latency();

    // machine mode with every kind of fault, flushes and fences
    run(RANDOM_CYCLES / 2);
    check_stale_refill();

    // translated code with aliases across bit 12
    set_mode(1'b1);
    run(RANDOM_CYCLES / 3);
    set_mode(1'b0);

    // reset in mid-traffic, with a block waiting in the first cycle after it
    traffic = 1'b1;
    repeat (500) @(posedge clk);
    reset_core(4);
    flush_pending = 1'b1;
    run(RANDOM_CYCLES / 6);
    settle(5000);

    // the miss event counts the demand requests since the last reset
    if (miss_events_since_reset != demand_requests_since_reset)
      fail($sformatf(
           "%0d miss events for %0d demand requests",
           miss_events_since_reset,
           demand_requests_since_reset
           ));
    if (miss_events == 0) fail("no miss events");
    if (walk_events == 0) fail("no itlb miss events");

    $display("blocks %0d packets %0d data %0d stalled %0d flushes %0d (with misses %0d)",
             blocks_sent, packets_checked, hit_packets, stalled_packets, flushes,
             flushes_with_misses);
    $display("demand requests %0d prefetches %0d errors %0d both registers busy %0d cycles",
             demand_requests, prefetch_requests, error_responses, both_registers_busy);
    $display("fences %0d (with refills out %0d) stale-code lines checked %0d resets %0d", fences,
             fences_with_refill, stale_lines_checked, resets);
    foreach (fault_packets[c]) $display("fault cause %0d: %0d packets", c, fault_packets[c]);

    if (!fault_packets.exists(EXC_INSN_ACCESS) || !fault_packets.exists(EXC_INSN_PAGE))
      fail("both fault causes were not seen");
    if ((prefetch_requests == 0) || (error_responses == 0) || (both_registers_busy == 0) ||
        (flushes_with_misses == 0) || (fences_with_refill == 0) || (stalled_packets == 0))
      fail("a scenario of the test plan was not reached");

    if (errors == 0) $display("PASS tb_icache");
    else $fatal(1, "FAIL tb_icache: %0d errors", errors);
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "FAIL tb_icache: time limit");
  end

endmodule
