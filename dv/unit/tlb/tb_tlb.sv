module tb_tlb #(
    parameter int unsigned CYCLES = 30000
);
  import dgf_pkg::*;

  localparam int unsigned Ports = 2;
  localparam int unsigned Entries = 32;
  // eight addresses keep the three regimes, with stale overlaps, within the entries
  localparam int unsigned PoolSize = 8;
  localparam int unsigned RemapPeriod = 263;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  priv_e priv;
  logic sum;
  logic mxr;
  logic [3:0] satp_mode;
  logic [Ports-1:0] lookup_valid;
  logic [Ports-1:0][VPN_W-1:0] lookup_vpn;
  access_e [Ports-1:0] lookup_access;
  logic [Ports-1:0] lookup_dirty;
  logic [Ports-1:0] hit;
  logic [Ports-1:0][PPN_W-1:0] ppn;
  logic [Ports-1:0] page_fault;
  logic [Ports-1:0] access_fault;
  logic [Ports-1:0] dirty_needed;
  logic [Ports-1:0] io;
  logic [Ports-1:0] lookup_oldest;
  logic clear_fault;
  logic [Ports-1:0] fault_taken;
  logic miss_launch;

  dgf_tlb_if mmu ();

  dgf_tlb #(
      .ENTRIES(Entries),
      .PORTS  (Ports)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .priv         (priv),
      .sum          (sum),
      .mxr          (mxr),
      .satp_mode    (satp_mode),
      .lookup_valid (lookup_valid),
      .lookup_vpn   (lookup_vpn),
      .lookup_access(lookup_access),
      .lookup_dirty (lookup_dirty),
      .lookup_reread('0),
      .lookup_oldest(lookup_oldest),
      .hit          (hit),
      .ppn          (ppn),
      .page_fault   (page_fault),
      .access_fault (access_fault),
      .dirty_needed (dirty_needed),
      .io           (io),
      .clear_fault  (clear_fault),
      .fault_taken  (fault_taken),
      .miss_launch  (miss_launch),
      .miss_busy    (),
      .mmu          (mmu.tlb)
  );

  int unsigned errors = 0;
  int unsigned hits = 0;
  int unsigned misses = 0;
  int unsigned fills = 0;
  int unsigned faults_seen = 0;
  int unsigned dirty_reports = 0;
  int unsigned refreshes = 0;
  int unsigned flushes = 0;
  int unsigned overlaps = 0;

  task automatic fail(string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  // ---------------------------------------------------------------- the translation the walker gives
  logic [VPN_W-1:0] pool[PoolSize];
  logic [PoolSize-1:0] a_done;
  logic [PoolSize-1:0] d_done;

  function automatic int unsigned mix(logic [VPN_W-1:0] vpn, int salt);
    int unsigned h = 32'h9e37_79b9 * (vpn[31:0] ^ 32'(salt)) + 32'(vpn[35:32]);
    return h ^ (h >> 15);
  endfunction

  function automatic logic translating(priv_e mode, logic [3:0] satp);
    return mode != PRIV_M && (satp == 4'd8 || satp == 4'd9);
  endfunction

  // one region of 2 MiB is one superpage when its hash says so; the page tables change now and
  // then without an sfence, which leaves stale entries of the other size overlapping new ones
  int unsigned epoch = 0;

  function automatic logic superpage(logic [VPN_W-1:0] vpn);
    return (mix(vpn >> 9, 7 + int'(epoch)) % 3) == 0;
  endfunction

  function automatic int pool_index(logic [VPN_W-1:0] vpn);
    for (int i = 0; i < PoolSize; i++) if (pool[i] == vpn) return i;
    return -1;
  endfunction

  function automatic tlb_entry_t mapping(logic [VPN_W-1:0] vpn, logic identity, logic machine,
                                         int updated);
    tlb_entry_t  entry;
    int unsigned h = mix(vpn, identity ? (machine ? 3 : 2) : 1);
    int unsigned g = mix(vpn >> 9, identity ? (machine ? 5 : 4) : 6);
    entry = '0;
    entry.identity = identity;
    if (identity) begin
      entry.ppn = vpn[PPN_W-1:0];
      {entry.r, entry.w, entry.x, entry.a, entry.d} = '1;
      {entry.pmp_r, entry.pmp_w, entry.pmp_x, entry.io} = 4'(h >> 4);
      return entry;
    end
    if (superpage(vpn)) begin
      entry.level = 2'd1;
      entry.ppn = PPN_W'(g << 9);
      {entry.r, entry.w, entry.x, entry.u} = 4'(g >> 10);
      {entry.pmp_r, entry.pmp_w, entry.pmp_x, entry.io} = 4'(g >> 16);
      entry.a = (g >> 20) & 1;
      entry.d = (g >> 21) & 1;
    end else begin
      entry.ppn = PPN_W'(h);
      entry.split = (h >> 30) & 1;
      {entry.r, entry.w, entry.x, entry.u} = 4'(h >> 10);
      {entry.pmp_r, entry.pmp_w, entry.pmp_x, entry.io} = 4'(h >> 16);
      entry.a = (h >> 20) & 1;
      entry.d = (h >> 21) & 1;
    end
    // a and d as a walker may leave them: a mostly set, d set after a dirty request
    entry.a = (updated >= 1) || ($urandom_range(9) < 7);
    entry.d = (updated >= 2) || ($urandom_range(1) == 1);
    return entry;
  endfunction

  function automatic logic walk_faults(logic [VPN_W-1:0] vpn, access_e access, output logic page);
    int unsigned h = mix(vpn, 11 + int'(access));
    page = (h >> 3) & 1;
    return (h % 11) == 0;
  endfunction

  // ---------------------------------------------------------------- model of the tlb contents
  // A fill takes the entry it refreshes, else the first free one, and the lowest matching entry
  // answers; the pool is small enough that no fill has to evict.
  typedef struct {
    tlb_entry_t entry;
    logic [VPN_W-1:0] vpn;
    logic machine;
  } cached_t;

  cached_t cache[Entries];
  logic [Entries-1:0] used;
  logic fault_valid;
  logic [VPN_W-1:0] fault_vpn;
  access_e fault_access;
  logic fault_identity;
  logic fault_machine;
  logic fault_page;

  function automatic logic covers(cached_t c, logic [VPN_W-1:0] vpn);
    return c.entry.level == 0 ? c.vpn == vpn : (c.vpn >> 9) == (vpn >> 9);
  endfunction

  function automatic int find(logic [VPN_W-1:0] vpn, logic identity, logic machine,
                              output int candidates);
    int first = -1;
    candidates = 0;
    for (int i = 0; i < Entries; i++) begin
      if (used[i] && cache[i].entry.identity == identity && cache[i].machine == machine && covers(
              cache[i], vpn
          )) begin
        candidates++;
        if (first < 0) first = i;
      end
    end
    return first;
  endfunction

  typedef struct {
    logic hit;
    logic [PPN_W-1:0] ppn;
    logic page_fault;
    logic access_fault;
    logic dirty_needed;
    logic io;
  } result_t;

  function automatic result_t expected(logic [VPN_W-1:0] vpn, access_e access, logic dirty,
                                       output int candidates);
    result_t r;
    logic identity = !translating(priv, satp_mode);
    logic machine = (priv == PRIV_M);
    int i;
    tlb_entry_t e;
    logic user_ok;
    logic page_ok;
    logic pmp_ok;
    r = '{default: 0};
    candidates = 0;
    if (fault_valid && fault_vpn == vpn && fault_access == access &&
        fault_identity == identity && fault_machine == machine) begin
      r.hit = 1;
      r.page_fault = fault_page;
      r.access_fault = !fault_page;
      return r;
    end
    i = find(vpn, identity, machine, candidates);
    if (i < 0) return r;
    e = cache[i].entry;
    r.ppn = e.level == 0 ? e.ppn : {e.ppn[PPN_W-1:9], vpn[8:0]};
    r.io = e.io;
    user_ok = (priv == PRIV_U) ? e.u : (!e.u || (sum && access != ACCESS_FETCH));
    case (access)
      ACCESS_FETCH: page_ok = e.x && user_ok;
      ACCESS_LOAD: page_ok = (e.r || (mxr && e.x)) && user_ok;
      default: page_ok = e.w && user_ok;
    endcase
    if (identity) page_ok = 1;
    pmp_ok = access == ACCESS_FETCH ? e.pmp_x : access == ACCESS_LOAD ? e.pmp_r : e.pmp_w;
    if (!identity && (!e.a || (access == ACCESS_STORE && !e.d && dirty && page_ok))) return r;
    r.hit = 1;
    r.page_fault = !page_ok;
    r.access_fault = page_ok && !pmp_ok;
    r.dirty_needed = page_ok && !identity && access == ACCESS_STORE && !e.d && !dirty;
    return r;
  endfunction

  // ---------------------------------------------------------------- walker stand-in
  logic busy;
  logic taken;
  int delay;
  logic [VPN_W-1:0] want_vpn;
  access_e want_access;
  logic want_dirty;
  priv_e want_priv;
  logic want_identity;
  logic want_machine;
  logic flush_now;
  logic flush_kind;
  logic [VPN_W-1:0] flush_vpn;

  always_comb begin
    mmu.flush_all = flush_now && flush_kind;
    mmu.flush_vpn_valid = flush_now && !flush_kind;
    mmu.flush_vpn = flush_vpn;
  end

  // ---------------------------------------------------------------- stimulus and checks
  initial begin
    rst_n = 1'b0;
    lookup_valid = '0;
    lookup_vpn = '0;
    lookup_access = '0;
    lookup_dirty = '0;
    lookup_oldest = '0;
    clear_fault = 0;
    fault_taken = '0;
    priv = PRIV_S;
    sum = 0;
    mxr = 0;
    satp_mode = 4'd8;
    mmu.req_ready = 0;
    mmu.resp_valid = 0;
    mmu.resp_id = 0;
    mmu.resp_vpn = '0;
    mmu.resp_access = ACCESS_LOAD;
    mmu.resp_entry = '0;
    mmu.resp_page_fault = 0;
    mmu.resp_access_fault = 0;
    flush_now = 0;
    flush_kind = 0;
    flush_vpn = '0;
    busy = 0;
    taken = 0;
    fault_valid = 0;
    used = '0;
    for (int i = 0; i < PoolSize; i++) begin
      pool[i] = VPN_W'({$urandom, $urandom}) & 36'h0_0003_ffff;
      if (i % 2 == 1) pool[i] = pool[i-1] ^ 36'h1;
    end
    a_done = '0;
    d_done = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      result_t want[Ports];
      logic [Ports-1:0] missed;
      logic [Ports-1:0] record_hit;
      logic busy_before;

      if (cycle % RemapPeriod == RemapPeriod - 1) epoch++;

      // context changes: a satp change comes with a full flush
      if (cycle % 997 == 0) begin
        priv = priv_e'($urandom_range(1) ? ($urandom_range(1) ? PRIV_S : PRIV_U) : PRIV_M);
        sum  = $urandom_range(1);
        mxr  = $urandom_range(1);
      end

      // lookups
      for (int p = 0; p < Ports; p++) begin
        lookup_valid[p] = ($urandom_range(99) < 70);
        lookup_vpn[p] = pool[$urandom_range(PoolSize-1)];
        lookup_access[p] = access_e'($urandom_range(2));
        lookup_dirty[p] = (lookup_access[p] == ACCESS_STORE) && ($urandom_range(3) == 0);
        lookup_oldest[p] = ($urandom_range(3) == 0);
        fault_taken[p] = lookup_oldest[p] && ($urandom_range(1) == 0);
      end
      clear_fault = ($urandom_range(499) == 0);

      // the walker answers or a flush comes, never both in one cycle
      flush_now = 0;
      mmu.resp_valid = 0;
      if ($urandom_range(299) == 0) begin
        flush_now  = 1;
        flush_kind = $urandom_range(1);
        flush_vpn  = pool[$urandom_range(PoolSize-1)];
        if (flush_kind && $urandom_range(1)) satp_mode = $urandom_range(1) ? 4'd8 : 4'd0;
      end else if (busy && taken && delay == 0) begin
        logic page;
        automatic int updated = 0;
        mmu.resp_valid = 1;
        mmu.resp_vpn = want_vpn;
        mmu.resp_access = want_access;
        if (!want_identity && walk_faults(want_vpn, want_access, page)) begin
          mmu.resp_page_fault   = page;
          mmu.resp_access_fault = !page;
        end else begin
          mmu.resp_page_fault = 0;
          mmu.resp_access_fault = 0;
          // the walker sets a, and d for a store that asked for it
          updated = ($urandom_range(3) == 0) ? 0 : 1 + int'(want_dirty);
        end
        mmu.resp_entry = mapping(want_vpn, want_identity, want_machine, updated);
      end
      mmu.req_ready = ($urandom_range(99) < 60);
      #1;

      // expected outputs from the model before the edge
      for (int p = 0; p < Ports; p++) begin
        int candidates;
        want[p] = expected(lookup_vpn[p], lookup_access[p], lookup_dirty[p], candidates);
        if (lookup_valid[p] && candidates > 1) overlaps++;
        missed[p] = lookup_valid[p] && !want[p].hit;
        record_hit[p] = fault_valid && fault_vpn == lookup_vpn[p] &&
            fault_access == lookup_access[p] &&
            fault_identity == !translating(priv, satp_mode) && fault_machine == (priv == PRIV_M);
        if (!lookup_valid[p]) continue;
        if (hit[p] !== want[p].hit) begin
          fail($sformatf(
               "port %0d vpn %h access %0d: hit %b, expected %b",
               p,
               lookup_vpn[p],
               lookup_access[p],
               hit[p],
               want[p].hit
               ));
          continue;
        end
        if (!want[p].hit) begin
          misses++;
          continue;
        end
        hits++;
        if ({page_fault[p], access_fault[p], dirty_needed[p]} !==
            {want[p].page_fault, want[p].access_fault, want[p].dirty_needed}) begin
          fail($sformatf(
               "port %0d vpn %h access %0d: faults %b, expected %b",
               p,
               lookup_vpn[p],
               lookup_access[p],
               {
                 page_fault[p], access_fault[p], dirty_needed[p]
               },
               {
                 want[p].page_fault, want[p].access_fault, want[p].dirty_needed
               }
               ));
        end
        if (want[p].page_fault || want[p].access_fault) faults_seen++;
        if (want[p].dirty_needed) dirty_reports++;
        if (!want[p].page_fault && !want[p].access_fault &&
            (ppn[p] !== want[p].ppn || io[p] !== want[p].io)) begin
          fail($sformatf(
               "port %0d vpn %h: ppn %h io %b, expected %h %b",
               p,
               lookup_vpn[p],
               ppn[p],
               io[p],
               want[p].ppn,
               want[p].io
               ));
        end
      end

      // a miss with the walker free launches the lowest missing port
      if (miss_launch !== (|missed && !busy && !flush_now)) begin
        fail($sformatf("miss_launch %b with misses %b busy %b", miss_launch, missed, busy));
      end

      @(posedge clk);
      // model updates at the edge
      busy_before = busy;
      if (flush_now) begin
        flushes++;
        busy = 0;
        taken = 0;
        fault_valid = 0;
        if (flush_kind) begin
          used = '0;
        end else begin
          for (int i = 0; i < Entries; i++) begin
            if (cache[i].entry.split || covers(cache[i], flush_vpn)) used[i] = 0;
          end
        end
      end else begin
        if (clear_fault) fault_valid = 0;
        // a port that takes a fault drops the record it hit
        for (int p = 0; p < Ports; p++) begin
          if (fault_taken[p] && record_hit[p]) fault_valid = 0;
        end
        if (mmu.resp_valid) begin
          busy  = 0;
          taken = 0;
          if (mmu.resp_page_fault || mmu.resp_access_fault) begin
            fault_valid = 1;
            fault_vpn = want_vpn;
            fault_access = want_access;
            fault_identity = want_identity;
            fault_machine = want_machine;
            fault_page = mmu.resp_page_fault;
          end else begin
            int candidates;
            automatic int i = find(want_vpn, want_identity, want_machine, candidates);
            cached_t c;
            c.entry = mmu.resp_entry;
            c.vpn = want_vpn;
            c.machine = want_machine;
            if (i >= 0) begin
              refreshes++;
            end else begin
              for (int j = Entries - 1; j >= 0; j--) if (!used[j]) i = j;
            end
            if (i < 0) begin
              fail("the model has no free entry for a fill");
            end else begin
              cache[i] = c;
              used[i]  = 1;
            end
            fills++;
          end
        end
        if (busy && taken && delay > 0) delay--;
        if (busy && !taken && mmu.req_valid && mmu.req_ready) begin
          taken = 1;
          delay = $urandom_range(5);
        end
        if (!busy_before && |missed) begin
          automatic int p = missed[0] ? 0 : 1;
          busy = 1;
          taken = 0;
          want_vpn = lookup_vpn[p];
          want_access = lookup_access[p];
          want_dirty = lookup_dirty[p] && (lookup_access[p] == ACCESS_STORE);
          want_priv = priv;
          want_identity = !translating(priv, satp_mode);
          want_machine = (priv == PRIV_M);
        end
      end
      @(negedge clk);

      // the request the tlb holds
      if (mmu.req_valid !== (busy && !taken)) begin
        fail($sformatf("req_valid %b, expected %b", mmu.req_valid, busy && !taken));
      end else if (mmu.req_valid && (mmu.req_vpn !== want_vpn || mmu.req_access !== want_access ||
                                     mmu.req_dirty !== want_dirty || mmu.req_priv !== want_priv)) begin
        fail($sformatf(
             "request vpn %h access %0d dirty %b priv %0d, expected %h %0d %b %0d",
             mmu.req_vpn,
             mmu.req_access,
             mmu.req_dirty,
             mmu.req_priv,
             want_vpn,
             want_access,
             want_dirty,
             want_priv
             ));
      end
    end

    $display(
        "tb_tlb: %0d hits, %0d misses, %0d fills (%0d refreshed), %0d faults, %0d dirty needed, %0d flushes, %0d overlapped lookups",
        hits, misses, fills, refreshes, faults_seen, dirty_reports, flushes, overlaps);
    if (hits < 1000 || fills < 200 || refreshes < 20 || faults_seen < 100 || dirty_reports < 20 ||
        flushes < 50 || overlaps < 100) begin
      fail("coverage too thin");
    end
    if (errors == 0) $display("PASS tb_tlb");
    else $fatal(1, "FAIL tb_tlb: %0d errors", errors);
    $finish;
  end

endmodule
