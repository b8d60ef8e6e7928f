module dgf_tlb
  import dgf_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned PORTS = 1,
    // misses outstanding at once, one or two
    parameter int unsigned MISSES = 1,
    // look up in one cycle and use the entry in the next
    parameter bit SPLIT = 1'b0,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // translation context of every port
    input priv_e       priv,
    input logic        sum,
    input logic        mxr,
    input logic  [3:0] satp_mode,

    // lookup, answered in the same cycle, or in the next one with SPLIT
    input  logic    [PORTS-1:0]            lookup_valid,
    input  logic    [PORTS-1:0][VPN_W-1:0] lookup_vpn,
    input  access_e [PORTS-1:0]            lookup_access,
    input  logic    [PORTS-1:0]            lookup_dirty,
    // send the page back to the walker even when its entry is usable
    input  logic    [PORTS-1:0]            lookup_reread,
    // the access is the oldest in the core, so its answer is kept until it has used it
    input  logic    [PORTS-1:0]            lookup_oldest,
    output logic    [PORTS-1:0]            hit,
    output logic    [PORTS-1:0][PPN_W-1:0] ppn,
    output logic    [PORTS-1:0]            page_fault,
    output logic    [PORTS-1:0]            access_fault,
    output logic    [PORTS-1:0]            dirty_needed,
    output logic    [PORTS-1:0]            io,

    // fault records stay until a flush, clear_fault, or a port that takes its fault; a walk out
    // at clear_fault leaves no record
    input  logic             clear_fault,
    input  logic [PORTS-1:0] fault_taken,
    output logic             miss_launch,
    // a miss is outstanding
    output logic             miss_busy,

    dgf_tlb_if.tlb mmu
);

  localparam logic [3:0] SatpSv39 = 4'd8;
  localparam logic [3:0] SatpSv48 = 4'd9;
  localparam int unsigned LevelBits = 9;
  localparam int unsigned LfsrWidth = 8;
  localparam int unsigned PortWidth = PORTS > 1 ? $clog2(PORTS) : 1;

  // what a lookup takes from the winning entry
  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    logic [1:0]       level;
    logic             io;
  } hit_data_t;

  typedef struct packed {
    logic refresh;
    logic page_fault;
    logic access_fault;
    logic dirty_needed;
  } outcome_t;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    access_e access;
    logic             identity;
    logic             machine;
    logic             page;
  } fault_record_t;

  // entries
  logic       [ENTRIES-1:0]            valid;
  logic       [ENTRIES-1:0][VPN_W-1:0] tag;
  logic       [ENTRIES-1:0]            tag_machine;
  tlb_entry_t [ENTRIES-1:0]            entry;

  // context
  logic                                translate;
  logic                                machine;
  logic                                bare;

  assign translate = (priv != PRIV_M) && ((satp_mode == SatpSv39) || (satp_mode == SatpSv48));
  assign machine   = (priv == PRIV_M);
  assign bare      = !translate && !machine;

  function automatic logic vpn_matches(logic [VPN_W-1:0] vpn, logic [VPN_W-1:0] entry_vpn,
                                       logic [1:0] level);
    logic [VPN_W-1:0] care;
    care = '1;
    for (int l = 1; l < 4; l++) begin
      if (level >= 2'(l)) begin
        care[(l-1)*LevelBits+:LevelBits] = '0;
      end
    end
    return ((vpn ^ entry_vpn) & care) == '0;
  endfunction

  // each helper reads only the fields it needs from a whole entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PPN_W-1:0] page_number(logic [VPN_W-1:0] vpn, logic [PPN_W-1:0] page,
                                                   logic [1:0] level);
    logic [PPN_W-1:0] result;
    result = page;
    for (int l = 1; l < 4; l++) begin
      if (level >= 2'(l)) begin
        result[(l-1)*LevelBits+:LevelBits] = vpn[(l-1)*LevelBits+:LevelBits];
      end
    end
    return result;
  endfunction

  function automatic logic page_allows(tlb_entry_t data, access_e access, priv_e mode,
                                       logic sum_bit, logic mxr_bit);
    logic user_ok;
    user_ok = (mode == PRIV_U) ? data.u : (!data.u || (sum_bit && (access != ACCESS_FETCH)));
    case (access)
      ACCESS_FETCH: return data.x && user_ok;
      ACCESS_LOAD:  return (data.r || (mxr_bit && data.x)) && user_ok;
      default:      return data.w && user_ok;
    endcase
  endfunction

  function automatic logic pmp_allows(tlb_entry_t data, access_e access);
    case (access)
      ACCESS_FETCH: return data.pmp_x;
      ACCESS_LOAD:  return data.pmp_r;
      default:      return data.pmp_w;
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned MissWidth = 1;

  // miss registers
  logic [MISSES-1:0] busy;
  logic [MISSES-1:0] sent;
  logic [MISSES-1:0] miss_oldest;
  logic [MISSES-1:0] miss_blind;
  logic [MISSES-1:0][VPN_W-1:0] miss_vpn;
  access_e [MISSES-1:0] miss_access;
  logic [MISSES-1:0] miss_dirty;
  logic [MISSES-1:0] miss_reread;
  priv_e [MISSES-1:0] miss_priv;
  logic [MISSES-1:0] miss_identity;
  logic [MISSES-1:0] miss_machine;
  logic [MISSES-1:0] miss_refresh;
  logic [MISSES-1:0][IndexWidth-1:0] miss_refresh_index;

  // fault records, one a miss register
  logic [MISSES-1:0] fault_valid;
  fault_record_t [MISSES-1:0] fault_record;

  // the answer kept for the oldest access
  logic lock_valid;
  logic lock_fault;
  logic [IndexWidth-1:0] lock_index;
  logic [MissWidth-1:0] lock_record;
  logic lock_entry;

  assign lock_entry = lock_valid && !lock_fault;

  // entries of the current regime; a translated entry never belongs to machine mode
  logic [ENTRIES-1:0] in_regime;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_regime
    assign in_regime[e] = entry[e].identity ? (tag_machine[e] ? machine : bare) :
        (!tag_machine[e] && translate);
  end

  // match
  logic [PORTS-1:0][ENTRIES-1:0] match_first;
  logic [PORTS-1:0][ MISSES-1:0] match_fault;

  for (genvar p = 0; p < PORTS; p++) begin : g_match_port
    logic [ENTRIES-1:0] address_match;

    for (genvar e = 0; e < ENTRIES; e++) begin : g_match
      assign address_match[e] = valid[e] && vpn_matches(lookup_vpn[p], tag[e], entry[e].level);
    end

    // the lowest matching entry wins, so a stale overlap still gives one whole entry
    always_comb begin
      match_first[p] = '0;
      for (int e = ENTRIES - 1; e >= 0; e--) begin
        if (address_match[e] && in_regime[e]) begin
          match_first[p]    = '0;
          match_first[p][e] = 1'b1;
        end
      end
    end

    for (genvar r = 0; r < MISSES; r++) begin : g_record
      assign match_fault[p][r] = fault_valid[r] && (fault_record[r].vpn == lookup_vpn[p]) &&
          (fault_record[r].access == lookup_access[p]) &&
          (fault_record[r].identity == !translate) && (fault_record[r].machine == machine);
    end
  end

  // use stage
  logic fill;
  logic fault_write;
  logic flush;

  assign flush = mmu.flush_all || mmu.flush_vpn_valid;

  logic [PORTS-1:0] use_valid;
  logic [PORTS-1:0][VPN_W-1:0] use_vpn;
  access_e [PORTS-1:0] use_access;
  logic [PORTS-1:0] use_dirty;
  logic [PORTS-1:0] use_reread;
  logic [PORTS-1:0] use_oldest;
  logic [PORTS-1:0][ENTRIES-1:0] use_first;
  logic [PORTS-1:0][MISSES-1:0] use_fault;
  priv_e use_priv;
  logic use_sum;
  logic use_mxr;
  logic use_translate;
  logic use_machine;
  logic use_stale;

  // With SPLIT the entry that matched is read a cycle after the compare. A fill, fault write or
  // flush in between may have changed that entry, so the lookup then reads as a miss and
  // launches nothing, and the requester looks up again.
  if (SPLIT) begin : g_split
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        use_valid <= '0;
        use_stale <= 1'b0;
      end else begin
        use_valid <= lookup_valid;
        use_stale <= fill || fault_write || flush;
      end
    end

    always_ff @(posedge clk) begin
      use_vpn       <= lookup_vpn;
      use_access    <= lookup_access;
      use_dirty     <= lookup_dirty;
      use_reread    <= lookup_reread;
      use_oldest    <= lookup_oldest;
      use_first     <= match_first;
      use_fault     <= match_fault;
      use_priv      <= priv;
      use_sum       <= sum;
      use_mxr       <= mxr;
      use_translate <= translate;
      use_machine   <= machine;
    end
  end else begin : g_direct
    assign use_valid     = lookup_valid;
    assign use_stale     = 1'b0;
    assign use_vpn       = lookup_vpn;
    assign use_access    = lookup_access;
    assign use_dirty     = lookup_dirty;
    assign use_reread    = lookup_reread;
    assign use_oldest    = lookup_oldest;
    assign use_first     = match_first;
    assign use_fault     = match_fault;
    assign use_priv      = priv;
    assign use_sum       = sum;
    assign use_mxr       = mxr;
    assign use_translate = translate;
    assign use_machine   = machine;
  end

  // outcome
  logic [PORTS-1:0] entry_hit;
  logic [PORTS-1:0] fault_hit;
  logic [PORTS-1:0] refresh;
  logic [PORTS-1:0][IndexWidth-1:0] hit_index;
  hit_data_t [PORTS-1:0] hit_data;
  logic [PORTS-1:0][ENTRIES-1:0] used_by;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    outcome_t [ENTRIES-1:0] outcome;
    outcome_t chosen;
    logic fault_page;

    assign used_by[p] = (use_valid[p] && !use_stale) ? use_first[p] : '0;

    // Each entry's outcome is worked out beside the address compare, so only the winner's
    // outcome bits pass the multiplexer.
    for (genvar e = 0; e < ENTRIES; e++) begin : g_outcome
      logic page_ok;
      logic pmp_ok;
      logic dirty_clear;
      logic stale;

      assign page_ok = entry[e].identity || page_allows(
          entry[e], use_access[p], use_priv, use_sum, use_mxr
      );
      assign pmp_ok = pmp_allows(entry[e], use_access[p]);
      assign dirty_clear = !entry[e].identity && (use_access[p] == ACCESS_STORE) && !entry[e].d;

      // a clear, or d clear for a permitted store that asks for it, sends the page back to the
      // walker
      assign stale = !entry[e].identity &&
          (!entry[e].a || (dirty_clear && use_dirty[p] && page_ok) || use_reread[p]);

      assign outcome[e].refresh = stale;
      assign outcome[e].page_fault = !stale && !page_ok;
      assign outcome[e].access_fault = !stale && page_ok && !pmp_ok;
      assign outcome[e].dirty_needed = !stale && page_ok && dirty_clear && !use_dirty[p];
    end

    always_comb begin
      hit_data[p]  = '0;
      chosen       = '0;
      hit_index[p] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        hit_data[p] = hit_data[p] |
            ({$bits(hit_data_t) {use_first[p][e]}} & {entry[e].ppn, entry[e].level, entry[e].io});
        chosen = chosen | ({$bits(outcome_t) {use_first[p][e]}} & outcome[e]);
        hit_index[p] = hit_index[p] | ({IndexWidth{use_first[p][e]}} & IndexWidth'(e));
      end
    end

    always_comb begin
      fault_page = 1'b0;
      for (int r = 0; r < MISSES; r++) begin
        fault_page = fault_page | (use_fault[p][r] && fault_record[r].page);
      end
    end

    assign entry_hit[p] = |use_first[p];
    assign fault_hit[p] = |use_fault[p];
    assign refresh[p] = chosen.refresh;

    assign hit[p] = !use_stale && (fault_hit[p] || (entry_hit[p] && !chosen.refresh));
    assign ppn[p] = page_number(use_vpn[p], hit_data[p].ppn, hit_data[p].level);
    assign io[p] = hit_data[p].io;
    assign page_fault[p] = !use_stale && (fault_hit[p] ? fault_page : chosen.page_fault);
    assign access_fault[p] = !use_stale && (fault_hit[p] ? !fault_page : chosen.access_fault);
    assign dirty_needed[p] = !use_stale && !fault_hit[p] && chosen.dirty_needed;
  end

  // Victim: the first free entry, else a pseudo-random one that has been hit since its fill.
  // A fill that has not been used yet is kept, so that younger accesses rarely evict the page of
  // an older one before it replays. The entry kept for the oldest access is never taken, which
  // is what guarantees progress when every entry is waiting for its first hit.
  logic [LfsrWidth-1:0] lfsr;
  logic [IndexWidth-1:0] victim;
  logic [IndexWidth-1:0] random_pick;
  logic [IndexWidth-1:0] random_victim;
  logic [IndexWidth-1:0] used_victim;
  logic used_found;
  logic [ENTRIES-1:0] fresh;
  logic [ENTRIES-1:0] used;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= LfsrWidth'(1);
    end else begin
      lfsr <= {lfsr[LfsrWidth-2:0], lfsr[7] ^ lfsr[5] ^ lfsr[4] ^ lfsr[3]};
    end
  end

  always_comb begin
    used = '0;
    for (int p = 0; p < PORTS; p++) begin
      used = used | used_by[p];
    end
  end

  assign random_pick = lfsr[IndexWidth-1:0];
  assign random_victim = (lock_entry && (random_pick == lock_index)) ?
      (random_pick ^ IndexWidth'(1)) : random_pick;

  always_comb begin
    used_found  = 1'b0;
    used_victim = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (valid[e] && !fresh[e] && !(lock_entry && (lock_index == IndexWidth'(e)))) begin
        used_found  = 1'b1;
        used_victim = IndexWidth'(e);
      end
    end
  end

  always_comb begin
    victim = (fresh[random_victim] && used_found) ? used_victim : random_victim;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid[e]) begin
        victim = IndexWidth'(e);
      end
    end
  end

  // miss selection: the lowest port whose page has no miss out, into the lowest free register
  logic launch;
  logic [PortWidth-1:0] launch_port;
  logic [MissWidth-1:0] launch_slot;
  logic [PORTS-1:0] pending;

  // with one register a pending page also means no free register
  if (MISSES > 1) begin : g_pending
    for (genvar p = 0; p < PORTS; p++) begin : g_port
      always_comb begin
        pending[p] = 1'b0;
        for (int m = 0; m < MISSES; m++) begin
          if (busy[m] && (miss_vpn[m] == use_vpn[p])) begin
            pending[p] = 1'b1;
          end
        end
      end
    end
  end else begin : g_single
    assign pending = '0;
  end

  always_comb begin
    launch      = 1'b0;
    launch_port = '0;
    launch_slot = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (use_valid[p] && !hit[p] && !pending[p]) begin
        launch      = !(&busy) && !flush && !use_stale;
        launch_port = PortWidth'(p);
      end
    end
    for (int m = MISSES - 1; m >= 0; m--) begin
      if (!busy[m]) begin
        launch_slot = MissWidth'(m);
      end
    end
  end

  assign miss_launch = launch;
  assign miss_busy   = |busy;

  // an oldest access that misses on a page already out marks that miss as its own
  logic [MISSES-1:0] oldest_waits;

  always_comb begin
    oldest_waits = '0;
    for (int m = 0; m < MISSES; m++) begin
      for (int p = 0; p < PORTS; p++) begin
        if (busy[m] && use_valid[p] && use_oldest[p] && !hit[p] && (miss_vpn[m] == use_vpn[p])) begin
          oldest_waits[m] = 1'b1;
        end
      end
    end
  end

  // answer
  logic [MissWidth-1:0] answer_slot;
  logic answer;
  logic answer_fault;
  logic answer_oldest;
  logic [MissWidth-1:0] fault_slot;
  logic [IndexWidth-1:0] fill_target;
  logic [VPN_W-1:0] answer_vpn;

  assign answer_slot   = (MISSES > 1) ? MissWidth'(mmu.resp_id) : '0;
  assign answer        = mmu.resp_valid && busy[answer_slot] && sent[answer_slot] && !flush;
  assign answer_fault  = mmu.resp_page_fault || mmu.resp_access_fault;
  assign answer_oldest = miss_oldest[answer_slot];
  assign fill          = answer && !answer_fault;
  assign fault_write   = answer && answer_fault && !miss_blind[answer_slot];
  assign fill_target   = miss_refresh[answer_slot] ? miss_refresh_index[answer_slot] : victim;
  assign answer_vpn    = miss_vpn[answer_slot];

  // a fault goes to the record of its miss register, unless the oldest access holds that one
  always_comb begin
    fault_slot = answer_slot;
    if ((MISSES > 1) && lock_valid && lock_fault && (lock_record == answer_slot) &&
        !answer_oldest) begin
      fault_slot = ~answer_slot;
    end
  end

  // request: the register shown first stays until taken
  logic [MissWidth-1:0] request_slot;
  logic [MissWidth-1:0] shown_slot;
  logic shown;

  always_comb begin
    request_slot = '0;
    for (int m = MISSES - 1; m >= 0; m--) begin
      if (busy[m] && !sent[m]) begin
        request_slot = MissWidth'(m);
      end
    end
    if ((MISSES > 1) && shown) begin
      request_slot = shown_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      shown <= 1'b0;
    end else begin
      shown <= mmu.req_valid && !mmu.req_ready;
    end
  end

  always_ff @(posedge clk) begin
    shown_slot <= request_slot;
  end

  // A walk started before a pipeline flush was checked against the privilege, SUM and MXR of
  // that time, which the flush may have changed, so its fault is dropped and the access walks again.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      busy        <= '0;
      sent        <= '0;
      miss_oldest <= '0;
      miss_blind  <= '0;
    end else begin
      for (int m = 0; m < MISSES; m++) begin
        if (launch && (launch_slot == MissWidth'(m))) begin
          busy[m]        <= 1'b1;
          sent[m]        <= 1'b0;
          miss_oldest[m] <= use_oldest[launch_port] && !clear_fault;
          miss_blind[m]  <= clear_fault;
        end else if (answer && (answer_slot == MissWidth'(m))) begin
          busy[m]        <= 1'b0;
          sent[m]        <= 1'b0;
          miss_oldest[m] <= 1'b0;
          miss_blind[m]  <= 1'b0;
        end else begin
          if (mmu.req_valid && mmu.req_ready && (request_slot == MissWidth'(m))) begin
            sent[m] <= 1'b1;
          end
          if (clear_fault) begin
            miss_oldest[m] <= 1'b0;
            miss_blind[m]  <= busy[m];
          end else if (oldest_waits[m]) begin
            miss_oldest[m] <= 1'b1;
          end
        end
      end
    end
  end

  // The miss registers, the fault records and every entry load on gated clocks. The write data
  // is common to all entries, so no register needs a hold multiplexer.
  for (genvar m = 0; m < MISSES; m++) begin : g_miss
    logic miss_clk;

    dgf_clock_gate u_miss_gate (
        .clk        (clk),
        .enable     (launch && (launch_slot == MissWidth'(m))),
        .test_enable(1'b0),
        .gated_clk  (miss_clk)
    );

    logic [VPN_W-1:0] stored_vpn;
    access_e stored_access;
    logic stored_dirty;
    logic stored_reread;
    priv_e stored_priv;
    logic stored_identity;
    logic stored_machine;
    logic stored_refresh;
    logic [IndexWidth-1:0] stored_refresh_index;

    always_ff @(posedge miss_clk) begin
      stored_vpn <= use_vpn[launch_port];
      stored_access <= use_access[launch_port];
      stored_dirty <= use_dirty[launch_port] && (use_access[launch_port] == ACCESS_STORE);
      stored_reread <= use_reread[launch_port];
      stored_priv <= use_priv;
      stored_identity <= !use_translate;
      stored_machine <= use_machine;
      stored_refresh <= refresh[launch_port];
      stored_refresh_index <= hit_index[launch_port];
    end

    assign miss_vpn[m]           = stored_vpn;
    assign miss_access[m]        = stored_access;
    assign miss_dirty[m]         = stored_dirty;
    assign miss_reread[m]        = stored_reread;
    assign miss_priv[m]          = stored_priv;
    assign miss_identity[m]      = stored_identity;
    assign miss_machine[m]       = stored_machine;
    assign miss_refresh[m]       = stored_refresh;
    assign miss_refresh_index[m] = stored_refresh_index;
  end

  assign mmu.req_valid  = busy[request_slot] && !sent[request_slot];
  assign mmu.req_id     = 1'(request_slot);
  assign mmu.req_vpn    = miss_vpn[request_slot];
  assign mmu.req_access = miss_access[request_slot];
  assign mmu.req_dirty  = miss_dirty[request_slot];
  assign mmu.req_reread = miss_reread[request_slot];
  assign mmu.req_priv   = miss_priv[request_slot];

  // fill
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic entry_clk;
    logic [VPN_W-1:0] stored_vpn;
    logic stored_machine;
    tlb_entry_t stored_entry;

    dgf_clock_gate u_gate (
        .clk        (clk),
        .enable     (fill && (fill_target == IndexWidth'(e))),
        .test_enable(1'b0),
        .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      stored_vpn     <= answer_vpn;
      stored_machine <= miss_machine[answer_slot];
      stored_entry   <= mmu.resp_entry;
    end

    assign tag[e]         = stored_vpn;
    assign tag_machine[e] = stored_machine;
    assign entry[e]       = stored_entry;
  end

  // fault records; a port that takes a fault drops the record it hit, but only the oldest access
  // drops the record kept for it
  for (genvar r = 0; r < MISSES; r++) begin : g_fault
    logic fault_clk;
    logic write;
    logic taken;
    logic stored_valid;
    fault_record_t stored_record;

    assign write = fault_write && (fault_slot == MissWidth'(r));

    always_comb begin
      taken = 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        if (fault_taken[p] && use_fault[p][r] && (use_oldest[p] ||
            !(lock_valid && lock_fault && (lock_record == MissWidth'(r))))) begin
          taken = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || flush || clear_fault) begin
        stored_valid <= 1'b0;
      end else if (write) begin
        stored_valid <= 1'b1;
      end else if (taken) begin
        stored_valid <= 1'b0;
      end
    end

    dgf_clock_gate u_fault_gate (
        .clk        (clk),
        .enable     (write),
        .test_enable(1'b0),
        .gated_clk  (fault_clk)
    );

    always_ff @(posedge fault_clk) begin
      stored_record.vpn      <= answer_vpn;
      stored_record.access   <= miss_access[answer_slot];
      stored_record.identity <= miss_identity[answer_slot];
      stored_record.machine  <= miss_machine[answer_slot];
      stored_record.page     <= mmu.resp_page_fault;
    end

    assign fault_valid[r]  = stored_valid;
    assign fault_record[r] = stored_record;
  end

  // lock on the oldest access's answer, dropped once that access has used it
  logic oldest_used;

  always_comb begin
    oldest_used = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (use_oldest[p] && used_by[p][lock_index]) begin
        oldest_used = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || clear_fault) begin
      lock_valid <= 1'b0;
    end else if (answer && answer_oldest) begin
      lock_valid <= 1'b1;
    end else if (lock_fault ? !fault_valid[lock_record] : oldest_used) begin
      lock_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (answer && answer_oldest) begin
      lock_fault  <= answer_fault;
      lock_index  <= fill_target;
      lock_record <= fault_slot;
    end
  end

  // fresh bits; a fill that finds every valid entry fresh starts them all over
  always_ff @(posedge clk) begin
    if (!rst_n || mmu.flush_all) begin
      fresh <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (fill && (fill_target == IndexWidth'(e))) begin
          fresh[e] <= 1'b1;
        end else if ((fill && (&valid) && !used_found) || used[e]) begin
          fresh[e] <= 1'b0;
        end
      end
    end
  end

  // valid bits; sfence by address also drops every split entry
  for (genvar e = 0; e < ENTRIES; e++) begin : g_valid
    logic address_hit;

    assign address_hit = vpn_matches(mmu.flush_vpn, tag[e], entry[e].level);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[e] <= 1'b0;
      end else if (mmu.flush_all) begin
        valid[e] <= 1'b0;
      end else if (mmu.flush_vpn_valid && (address_hit || entry[e].split)) begin
        valid[e] <= 1'b0;
      end else if (fill && (fill_target == IndexWidth'(e))) begin
        valid[e] <= 1'b1;
      end
    end
  end

endmodule
