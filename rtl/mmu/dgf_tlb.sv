module dgf_tlb
  import dgf_pkg::*;
#(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned PORTS = 1,
    localparam int unsigned IndexWidth = $clog2(ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    // translation context of every port
    input priv_e       priv,
    input logic        sum,
    input logic        mxr,
    input logic  [3:0] satp_mode,

    // lookup, answered in the same cycle
    input  logic    [PORTS-1:0]            lookup_valid,
    input  logic    [PORTS-1:0][VPN_W-1:0] lookup_vpn,
    input  access_e [PORTS-1:0]            lookup_access,
    input  logic    [PORTS-1:0]            lookup_dirty,
    output logic    [PORTS-1:0]            hit,
    output logic    [PORTS-1:0][PPN_W-1:0] ppn,
    output logic    [PORTS-1:0]            page_fault,
    output logic    [PORTS-1:0]            access_fault,
    output logic    [PORTS-1:0]            dirty_needed,
    output logic    [PORTS-1:0]            io,

    // the last walk that faulted stays visible until a flush or this pulse
    input  logic clear_fault,
    output logic miss_launch,

    dgf_tlb_if.tlb mmu
);

  localparam logic [3:0] SatpSv39 = 4'd8;
  localparam logic [3:0] SatpSv48 = 4'd9;
  localparam int unsigned LevelBits = 9;
  localparam int unsigned LfsrWidth = 8;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    logic             machine;
    tlb_entry_t       data;
  } slot_t;

  typedef struct packed {
    logic [VPN_W-1:0] vpn;
    access_e access;
    logic             identity;
    logic             machine;
    logic             page;
  } fault_record_t;

  logic [ENTRIES-1:0] valid;
  slot_t slots[ENTRIES];

  // context
  logic translate;
  logic machine;

  assign translate = (priv != PRIV_M) && ((satp_mode == SatpSv39) || (satp_mode == SatpSv48));
  assign machine   = (priv == PRIV_M);

  function automatic logic vpn_matches(logic [VPN_W-1:0] vpn, logic [VPN_W-1:0] tag,
                                       logic [1:0] level);
    logic [VPN_W-1:0] care;
    care = '1;
    for (int l = 1; l < 4; l++) begin
      if (level >= 2'(l)) begin
        care[(l-1)*LevelBits+:LevelBits] = '0;
      end
    end
    return ((vpn ^ tag) & care) == '0;
  endfunction

  // each helper reads only the fields it needs from a whole entry
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PPN_W-1:0] page_number(logic [VPN_W-1:0] vpn, tlb_entry_t entry);
    logic [PPN_W-1:0] result;
    result = entry.ppn;
    for (int l = 1; l < 4; l++) begin
      if (entry.level >= 2'(l)) begin
        result[(l-1)*LevelBits+:LevelBits] = vpn[(l-1)*LevelBits+:LevelBits];
      end
    end
    return result;
  endfunction

  function automatic logic page_allows(tlb_entry_t entry, access_e access, priv_e mode,
                                       logic sum_bit, logic mxr_bit);
    logic user_ok;
    user_ok = (mode == PRIV_U) ? entry.u : (!entry.u || (sum_bit && (access != ACCESS_FETCH)));
    case (access)
      ACCESS_FETCH: return entry.x && user_ok;
      ACCESS_LOAD:  return (entry.r || (mxr_bit && entry.x)) && user_ok;
      default:      return entry.w && user_ok;
    endcase
  endfunction

  function automatic logic pmp_allows(tlb_entry_t entry, access_e access);
    case (access)
      ACCESS_FETCH: return entry.pmp_x;
      ACCESS_LOAD:  return entry.pmp_r;
      default:      return entry.pmp_w;
    endcase
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // miss register
  logic busy;
  logic sent;
  logic [VPN_W-1:0] miss_vpn;
  access_e miss_access;
  logic miss_dirty;
  priv_e miss_priv;
  logic miss_identity;
  logic miss_machine;
  logic [IndexWidth-1:0] miss_target;

  // fault record
  logic fault_valid;
  fault_record_t fault_record;

  // lookup
  logic [PORTS-1:0][ENTRIES-1:0] match;
  logic [PORTS-1:0][ENTRIES-1:0] first;
  logic [PORTS-1:0] entry_hit;
  logic [PORTS-1:0] fault_hit;
  logic [PORTS-1:0] refresh;
  logic [PORTS-1:0][IndexWidth-1:0] hit_index;
  tlb_entry_t [PORTS-1:0] hit_entry;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic page_ok;
    logic pmp_ok;
    logic dirty_clear;

    for (genvar e = 0; e < ENTRIES; e++) begin : g_match
      assign match[p][e] = valid[e] && (slots[e].data.identity == !translate) &&
          (slots[e].machine == machine) &&
          vpn_matches(
          lookup_vpn[p], slots[e].vpn, slots[e].data.level
      );
    end

    // the lowest matching entry wins, so a stale overlap still gives one whole entry
    always_comb begin
      first[p]     = '0;
      hit_index[p] = '0;
      for (int e = ENTRIES - 1; e >= 0; e--) begin
        if (match[p][e]) begin
          first[p]     = '0;
          first[p][e]  = 1'b1;
          hit_index[p] = IndexWidth'(e);
        end
      end
    end

    always_comb begin
      hit_entry[p] = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        hit_entry[p] = hit_entry[p] | ({$bits(tlb_entry_t) {first[p][e]}} & slots[e].data);
      end
    end

    assign entry_hit[p] = |match[p];
    assign fault_hit[p] = fault_valid && (fault_record.vpn == lookup_vpn[p]) &&
        (fault_record.access == lookup_access[p]) && (fault_record.identity == !translate) &&
        (fault_record.machine == machine);

    assign page_ok = hit_entry[p].identity || page_allows(
        hit_entry[p], lookup_access[p], priv, sum, mxr
    );
    assign pmp_ok = pmp_allows(hit_entry[p], lookup_access[p]);
    assign dirty_clear = !hit_entry[p].identity && (lookup_access[p] == ACCESS_STORE) &&
        !hit_entry[p].d;

    // a clear, or d clear for a permitted store that asks for it, sends the page back to the walker
    assign refresh[p] = entry_hit[p] && !hit_entry[p].identity &&
        (!hit_entry[p].a || (dirty_clear && lookup_dirty[p] && page_ok));

    assign hit[p] = fault_hit[p] || (entry_hit[p] && !refresh[p]);
    assign ppn[p] = page_number(lookup_vpn[p], hit_entry[p]);
    assign io[p] = hit_entry[p].io;
    assign page_fault[p] = fault_hit[p] ? fault_record.page :
        (entry_hit[p] && !refresh[p] && !page_ok);
    assign access_fault[p] = fault_hit[p] ? !fault_record.page :
        (entry_hit[p] && !refresh[p] && page_ok && !pmp_ok);
    assign dirty_needed[p] = !fault_hit[p] && entry_hit[p] && !refresh[p] && page_ok &&
        dirty_clear && !lookup_dirty[p];
  end

  // victim: the first free entry, else a pseudo-random one
  logic [ LfsrWidth-1:0] lfsr;
  logic [IndexWidth-1:0] victim;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr <= LfsrWidth'(1);
    end else begin
      lfsr <= {lfsr[LfsrWidth-2:0], lfsr[7] ^ lfsr[5] ^ lfsr[4] ^ lfsr[3]};
    end
  end

  always_comb begin
    victim = lfsr[IndexWidth-1:0];
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!valid[e]) begin
        victim = IndexWidth'(e);
      end
    end
  end

  // miss selection, lowest port first
  logic launch;
  logic [$clog2(PORTS+1)-1:0] launch_port;
  logic flush;

  assign flush = mmu.flush_all || mmu.flush_vpn_valid;

  always_comb begin
    launch      = 1'b0;
    launch_port = '0;
    for (int p = PORTS - 1; p >= 0; p--) begin
      if (lookup_valid[p] && !hit[p]) begin
        launch      = !busy && !flush;
        launch_port = ($clog2(PORTS + 1))'(p);
      end
    end
  end

  assign miss_launch = launch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      sent <= 1'b0;
    end else if (flush) begin
      busy <= 1'b0;
      sent <= 1'b0;
    end else if (launch) begin
      busy <= 1'b1;
      sent <= 1'b0;
    end else begin
      if (mmu.req_valid && mmu.req_ready) begin
        sent <= 1'b1;
      end
      if (mmu.resp_valid && sent) begin
        busy <= 1'b0;
        sent <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      miss_vpn      <= lookup_vpn[launch_port];
      miss_access   <= lookup_access[launch_port];
      miss_dirty    <= lookup_dirty[launch_port] && (lookup_access[launch_port] == ACCESS_STORE);
      miss_priv     <= priv;
      miss_identity <= !translate;
      miss_machine  <= machine;
      miss_target   <= refresh[launch_port] ? hit_index[launch_port] : victim;
    end
  end

  assign mmu.req_valid  = busy && !sent;
  assign mmu.req_vpn    = miss_vpn;
  assign mmu.req_access = miss_access;
  assign mmu.req_dirty  = miss_dirty;
  assign mmu.req_priv   = miss_priv;

  // fill and fault record
  logic answer;
  logic answer_fault;

  assign answer       = mmu.resp_valid && busy && sent && !flush;
  assign answer_fault = mmu.resp_page_fault || mmu.resp_access_fault;

  always_ff @(posedge clk) begin
    if (answer && !answer_fault) begin
      slots[miss_target].vpn     <= miss_vpn;
      slots[miss_target].machine <= miss_machine;
      slots[miss_target].data    <= mmu.resp_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_valid <= 1'b0;
    end else if (flush || clear_fault) begin
      fault_valid <= 1'b0;
    end else if (answer && answer_fault) begin
      fault_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (answer && answer_fault) begin
      fault_record.vpn      <= miss_vpn;
      fault_record.access   <= miss_access;
      fault_record.identity <= miss_identity;
      fault_record.machine  <= miss_machine;
      fault_record.page     <= mmu.resp_page_fault;
    end
  end

  // valid bits; sfence by address also drops every split entry
  for (genvar e = 0; e < ENTRIES; e++) begin : g_valid
    logic address_hit;

    assign address_hit = vpn_matches(mmu.flush_vpn, slots[e].vpn, slots[e].data.level);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[e] <= 1'b0;
      end else if (mmu.flush_all) begin
        valid[e] <= 1'b0;
      end else if (mmu.flush_vpn_valid && (address_hit || slots[e].data.split)) begin
        valid[e] <= 1'b0;
      end else if (answer && !answer_fault && (miss_target == IndexWidth'(e))) begin
        valid[e] <= 1'b1;
      end
    end
  end

endmodule
