module dgf_tlb_formal
  import dgf_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned PORTS = 2,
    parameter bit SPLIT = 1'b0,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    input priv_e       priv,
    input logic        sum,
    input logic        mxr,
    input logic  [3:0] satp_mode,

    input logic    [PORTS-1:0]            lookup_valid,
    input logic    [PORTS-1:0][VPN_W-1:0] lookup_vpn,
    input access_e [PORTS-1:0]            lookup_access,
    input logic    [PORTS-1:0]            lookup_dirty,
    input logic    [PORTS-1:0]            lookup_oldest,
    input logic                           clear_fault,
    input logic    [PORTS-1:0]            fault_taken,

    input logic                   req_ready,
    input logic                   resp_valid,
    input logic       [VPN_W-1:0] resp_vpn,
    input access_e                resp_access,
    input tlb_entry_t             resp_entry,
    input logic                   resp_page_fault,
    input logic                   resp_access_fault,
    input logic                   flush_all,
    input logic                   flush_vpn_valid,
    input logic       [VPN_W-1:0] flush_vpn
);

  localparam int unsigned LevelBits = 9;

  logic [PORTS-1:0]            hit;
  logic [PORTS-1:0][PPN_W-1:0] ppn;
  logic [PORTS-1:0]            page_fault;
  logic [PORTS-1:0]            access_fault;
  logic [PORTS-1:0]            dirty_needed;
  logic [PORTS-1:0]            io;
  logic                        miss_launch;

  dgf_tlb_if mmu ();

  assign mmu.req_ready         = req_ready;
  assign mmu.resp_valid        = resp_valid;
  assign mmu.resp_vpn          = resp_vpn;
  assign mmu.resp_access       = resp_access;
  assign mmu.resp_entry        = resp_entry;
  assign mmu.resp_page_fault   = resp_page_fault;
  assign mmu.resp_access_fault = resp_access_fault;
  assign mmu.flush_all         = flush_all;
  assign mmu.flush_vpn_valid   = flush_vpn_valid;
  assign mmu.flush_vpn         = flush_vpn;

  dgf_tlb #(
      .ENTRIES(ENTRIES),
      .PORTS  (PORTS),
      .SPLIT  (SPLIT)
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
      .mmu          (mmu)
  );

  // reset in the first cycle
  logic started = 1'b0;
  logic reset_done = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      reset_done <= 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // legal encodings only, and the walker may answer at any time, also with no walk out
  always_comb begin
    assume (priv != priv_e'(2'd2));
    assume (resp_access != access_e'(2'd3));
    for (int p = 0; p < PORTS; p++) begin
      assume (lookup_access[p] != access_e'(2'd3));
    end
  end

  // walker side: one walk accepted since the last flush and not yet answered
  logic flush;
  logic answer;
  logic walk_out;
  logic [VPN_W-1:0] walk_vpn;

  assign flush  = flush_all || flush_vpn_valid;
  assign answer = walk_out && resp_valid && !flush;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      walk_out <= 1'b0;
    end else if (mmu.req_valid && req_ready) begin
      walk_out <= 1'b1;
      walk_vpn <= mmu.req_vpn;
    end else if (resp_valid) begin
      walk_out <= 1'b0;
    end
  end

  // addresses that no entry may hold until the next answer
  logic cleared_all;
  logic cleared_one;
  logic cleared_fault;
  logic [VPN_W-1:0] cleared_vpn;

  always_ff @(posedge clk) begin
    if (!rst_n || flush_all) begin
      cleared_all   <= 1'b1;
      cleared_one   <= 1'b0;
      cleared_fault <= 1'b1;
    end else if (flush_vpn_valid) begin
      cleared_one   <= 1'b1;
      cleared_fault <= 1'b1;
      cleared_vpn   <= flush_vpn;
    end else if (answer) begin
      cleared_all   <= 1'b0;
      cleared_one   <= 1'b0;
      cleared_fault <= 1'b0;
    end
  end

  // The lookup that hit answers, made a cycle earlier in a split tlb. A split hit that answers no
  // lookup carries no meaning, but a same-cycle hit is held low with or without a lookup.
  logic [PORTS-1:0]            answered_valid;
  logic [PORTS-1:0][VPN_W-1:0] answered_vpn;

  if (SPLIT) begin : g_split
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        answered_valid <= '0;
      end else begin
        answered_valid <= lookup_valid;
      end
      answered_vpn <= lookup_vpn;
    end
  end else begin : g_same
    assign answered_valid = '1;
    assign answered_vpn   = lookup_vpn;
  end

  // the last request, to check that it holds until taken
  logic                past_valid;
  logic                request_waiting;
  logic    [VPN_W-1:0] request_vpn;
  access_e             request_access;
  logic                request_dirty;
  priv_e               request_priv;
  logic                launched;

  always_ff @(posedge clk) begin
    past_valid      <= started && rst_n;
    request_waiting <= mmu.req_valid && !req_ready && !flush;
    request_vpn     <= mmu.req_vpn;
    request_access  <= mmu.req_access;
    request_dirty   <= mmu.req_dirty;
    request_priv    <= mmu.req_priv;
    launched        <= miss_launch;
  end

  // reference winner: the lowest valid entry of the current regime whose page holds the address
  logic machine_context;
  logic identity_context;

  assign machine_context  = (priv == PRIV_M);
  assign identity_context = machine_context || !(satp_mode == 4'd8 || satp_mode == 4'd9);

  logic [PORTS-1:0] found;
  logic [PORTS-1:0][IndexWidth-1:0] winner;
  logic [PORTS-1:0][PPN_W-1:0] winner_ppn;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      found[p]      = 1'b0;
      winner[p]     = '0;
      winner_ppn[p] = '0;
      for (int e = ENTRIES - 1; e >= 0; e--) begin
        int unsigned shift;
        shift = LevelBits * int'(dut.entry[e].level);
        if (dut.valid[e] && dut.entry[e].identity == identity_context &&
            dut.tag_machine[e] == machine_context &&
            (lookup_vpn[p] >> shift) == (dut.tag[e] >> shift)) begin
          found[p] = 1'b1;
          winner[p] = IndexWidth'(e);
          winner_ppn[p] = ((dut.entry[e].ppn >> shift) << shift) |
              (PPN_W'(lookup_vpn[p]) & ~({PPN_W{1'b1}} << shift));
        end
      end
    end
  end

  // properties
  always_comb begin
    if (reset_done && rst_n) begin
      // one miss out at a time, and a launch asks the walker in the next cycle
      if (walk_out) begin
        assert (!mmu.req_valid);
      end
      if (past_valid && launched) begin
        assert (mmu.req_valid);
      end
      if (past_valid && request_waiting) begin
        assert (mmu.req_valid && mmu.req_vpn == request_vpn && mmu.req_access == request_access &&
                mmu.req_dirty == request_dirty && mmu.req_priv == request_priv);
      end

      // only the answer to the walk out fills, and with the address it asked for
      if (dut.fill || dut.fault_write) begin
        assert (answer);
        assert (dut.miss_vpn == walk_vpn);
      end

      // a flush drops every entry it names, the fault record and the walk in flight
      if (cleared_fault) begin
        assert (!dut.fault_valid);
      end
      for (int p = 0; p < PORTS; p++) begin
        if (answered_valid[p] && (cleared_all || (cleared_one && answered_vpn[p] == cleared_vpn)))
        begin
          assert (!hit[p]);
        end
      end

      // the lowest matching entry wins, whole (same-cycle form only)
      for (int p = 0; p < PORTS; p++) begin
        if (!SPLIT) begin
          assert (dut.entry_hit[p] == found[p]);
          if (found[p]) begin
            assert (dut.hit_index[p] == winner[p]);
            if (hit[p] && !dut.fault_hit[p]) begin
              assert (ppn[p] == winner_ppn[p]);
              assert (io[p] == dut.entry[winner[p]].io);
            end
          end
        end
      end
    end
  end

  // reachability: a hit with two entries holding the address, and a fill after a flush
  logic flushed_once;
  logic [2:0] holders;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed_once <= 1'b0;
    end else if (flush) begin
      flushed_once <= 1'b1;
    end
  end

  always_comb begin
    holders = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      holders += 3'(dut.g_match_port[0].address_match[e] && dut.in_regime[e]);
    end
    if (reset_done && rst_n) begin
      cover (lookup_valid[0] && hit[0] && holders >= 3'd2);
      cover (flushed_once && dut.fill);
    end
  end

  // white-box invariants on the miss register, the fault record and the valid bits. They make
  // the properties above inductive, and they are proved with them.

  always_comb begin
    if (reset_done) begin
      assert (walk_out == (dut.busy && dut.sent));
      assert (dut.busy || !dut.sent);
      assert (cleared_fault || (!cleared_all && !cleared_one));
      if (walk_out) begin
        assert (dut.miss_vpn == walk_vpn);
      end
      if (past_valid && launched) begin
        assert (dut.busy && !dut.sent);
      end
      if (past_valid && request_waiting) begin
        assert (dut.busy && !dut.sent && dut.miss_vpn == request_vpn &&
                dut.miss_access == request_access && dut.miss_dirty == request_dirty &&
                dut.miss_priv == request_priv);
      end
      if (cleared_fault) begin
        assert (!dut.fault_valid);
      end
      for (int e = 0; e < ENTRIES; e++) begin
        int unsigned shift;
        shift = LevelBits * int'(dut.entry[e].level);
        if (cleared_all) begin
          assert (!dut.valid[e]);
        end
        if (cleared_one && dut.valid[e]) begin
          assert ((cleared_vpn >> shift) != (dut.tag[e] >> shift));
        end
      end
    end
  end

endmodule
