module dgf_mmu_walker
  import dgf_pkg::*;
  import dgf_mmu_pkg::*;
#(
    parameter logic [PADDR_W-1:0] MAIN0_BASE = MAIN0_BASE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN0_SIZE = MAIN0_SIZE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN1_BASE = MAIN1_BASE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN1_SIZE = MAIN1_SIZE_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // request
    input  logic                 req_valid,
    output logic                 req_ready,
    input  logic    [ VPN_W-1:0] req_vpn,
    input  access_e              req_access,
    input  logic                 req_dirty,
    input  priv_e                req_priv,
    // first table from the page-walk cache, when cached is set
    input  logic                 req_cached,
    input  logic    [       1:0] req_level,
    input  logic    [PAGE_W-1:0] req_table,

    // context
    input logic      [          3:0] satp_mode,
    input logic      [PTE_PPN_W-1:0] satp_ppn,
    input logic                      sum,
    input logic                      mxr,
    input logic                      adue,
    input pmp_rule_t [  NUM_PMP-1:0] rules,

    // result, held until taken
    output logic                   resp_valid,
    input  logic                   resp_ready,
    output logic       [VPN_W-1:0] resp_vpn,
    output tlb_entry_t             resp_entry,
    output logic                   resp_page_fault,
    output logic                   resp_access_fault,

    // pointer ptes for the page-walk cache
    output logic              cache_fill,
    output logic [       1:0] cache_level,
    output logic [PAGE_W-1:0] cache_table,

    // page-table port
    output logic                ptw_req_valid,
    input  logic                ptw_req_ready,
    output logic  [PADDR_W-1:3] ptw_req_paddr,
    output logic                ptw_req_update,
    output xlen_t               ptw_req_expected,
    output logic  [        7:0] ptw_req_set_bits,
    input  logic                ptw_resp_valid,
    input  xlen_t               ptw_resp_data,
    input  logic                ptw_resp_error
);

  localparam logic [3:0] SatpSv39 = 4'd8;
  localparam logic [3:0] SatpSv48 = 4'd9;
  localparam int unsigned PteV = 0;
  localparam int unsigned PteR = 1;
  localparam int unsigned PteW = 2;
  localparam int unsigned PteX = 3;
  localparam int unsigned PteU = 4;
  localparam int unsigned PteA = 6;
  localparam int unsigned PteD = 7;
  localparam int unsigned PtePpnLsb = 10;
  localparam int unsigned PteReservedLsb = 54;

  typedef enum logic [3:0] {
    IDLE,
    START,
    PTE_CHECK,
    PTE_READ,
    PTE_WAIT,
    PTE_DECODE,
    UPDATE_REQUEST,
    UPDATE_WAIT,
    LEAF_SETUP,
    LEAF_CHECK,
    RESPOND
  } state_e;

  state_e state;
  logic aborted;

  // request
  logic [VPN_W-1:0] vpn;
  access_e access;
  logic dirty;
  priv_e priv;
  logic cached;
  logic [1:0] cached_level;
  logic [PAGE_W-1:0] cached_table;

  // walk
  logic translated;
  logic [1:0] level;
  logic [PTE_PPN_W-1:0] table_ppn;
  xlen_t pte;
  logic pte_writable;
  logic [7:0] set_bits;

  // pmp query
  logic [PAGE_W-1:0] query_base;
  logic [1:0] query_level;
  // pages of the region less one, kept beside the level so the checker starts from a register
  logic [PAGE_W-1:0] query_mask;
  logic query_machine;
  logic second_pass;

  // result
  tlb_entry_t entry;
  logic page_fault;
  logic access_fault;

  // checker on the registered query
  logic pmp_r;
  logic pmp_w;
  logic pmp_x;
  logic pmp_io;
  logic pmp_uniform;

  dgf_mmu_pmp_check #(
      .MAIN0_BASE(MAIN0_BASE),
      .MAIN0_SIZE(MAIN0_SIZE),
      .MAIN1_BASE(MAIN1_BASE),
      .MAIN1_SIZE(MAIN1_SIZE)
  ) u_check (
      .rules  (rules),
      .base   (query_base),
      .mask   (query_mask),
      .machine(query_machine),
      .r      (pmp_r),
      .w      (pmp_w),
      .x      (pmp_x),
      .io     (pmp_io),
      .uniform(pmp_uniform)
  );

  // pte fields
  logic pte_v;
  logic pte_r;
  logic pte_w;
  logic pte_x;
  logic pte_u;
  logic pte_a;
  logic pte_d;
  logic [PTE_PPN_W-1:0] pte_ppn;
  logic pte_malformed;
  logic pte_pointer;
  logic leaf_allowed;
  logic leaf_misaligned;
  logic [8:0] vpn_index;
  logic store;

  assign pte_v = pte[PteV];
  assign pte_r = pte[PteR];
  assign pte_w = pte[PteW];
  assign pte_x = pte[PteX];
  assign pte_u = pte[PteU];
  assign pte_a = pte[PteA];
  assign pte_d = pte[PteD];
  assign pte_ppn = pte[PtePpnLsb+:PTE_PPN_W];
  assign pte_malformed = !pte_v || (!pte_r && pte_w) || (|pte[XLEN-1:PteReservedLsb]);
  assign pte_pointer = !pte_r && !pte_x;
  assign vpn_index = vpn[level*LEVEL_BITS+:LEVEL_BITS];
  assign store = (access == ACCESS_STORE);
  assign leaf_misaligned = |(pte_ppn[PAGE_W-1:0] & level_mask(level));

  always_comb begin
    logic user_ok;
    user_ok = (priv == PRIV_U) ? pte_u : (!pte_u || (sum && (access != ACCESS_FETCH)));
    case (access)
      ACCESS_FETCH: leaf_allowed = pte_x && user_ok;
      ACCESS_LOAD:  leaf_allowed = (pte_r || (mxr && pte_x)) && user_ok;
      default:      leaf_allowed = pte_w && user_ok;
    endcase
  end

  // a/d: a for any access, d only for a store sent from the rob head
  logic needs_a;
  logic needs_d;
  logic [7:0] wanted_bits;

  assign needs_a = !pte_a;
  assign needs_d = store && !pte_d;
  assign wanted_bits = (needs_a ? 8'(1 << PteA) : 8'h00) | ((needs_d && dirty) ? 8'(1 << PteD) : 8'h00);

  // start of a walk
  logic start_translated;
  logic sv39_bad;

  assign start_translated = (priv != PRIV_M) &&
      ((satp_mode == SatpSv39) || (satp_mode == SatpSv48));
  assign sv39_bad = (satp_mode == SatpSv39) && !((&vpn[VPN_W-1:26]) || !(|vpn[VPN_W-1:26]));

  logic outstanding;
  assign outstanding = (state == PTE_READ) || (state == PTE_WAIT) ||
      (state == UPDATE_REQUEST) || (state == UPDATE_WAIT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= IDLE;
      aborted <= 1'b0;
    end else if (flush && !outstanding) begin
      state   <= IDLE;
      aborted <= 1'b0;
    end else begin
      if (flush) begin
        aborted <= 1'b1;
      end
      case (state)
        IDLE: begin
          if (req_valid) begin
            state <= START;
          end
        end
        START: begin
          if (!start_translated) begin
            state <= (|vpn[VPN_W-1:PAGE_W]) ? RESPOND : LEAF_CHECK;
          end else begin
            state <= sv39_bad ? RESPOND : PTE_CHECK;
          end
        end
        PTE_CHECK: begin
          state <= ((|table_ppn[PTE_PPN_W-1:PAGE_W]) || !pmp_r || pmp_io) ? RESPOND : PTE_READ;
        end
        PTE_READ: begin
          if (ptw_req_ready) begin
            state <= PTE_WAIT;
          end
        end
        PTE_WAIT: begin
          if (ptw_resp_valid) begin
            state <= (aborted || flush) ? IDLE : (ptw_resp_error ? RESPOND : PTE_DECODE);
            if (aborted || flush) begin
              aborted <= 1'b0;
            end
          end
        end
        PTE_DECODE: begin
          if (pte_malformed) begin
            state <= RESPOND;
          end else if (pte_pointer) begin
            state <= ((level == 2'd0) || pte_d || pte_a || pte_u) ? RESPOND : PTE_CHECK;
          end else if (!leaf_allowed || leaf_misaligned) begin
            state <= RESPOND;
          end else if (!adue && (needs_a || needs_d)) begin
            state <= RESPOND;
          end else if (wanted_bits != '0) begin
            state <= pte_writable ? UPDATE_REQUEST : RESPOND;
          end else begin
            state <= LEAF_SETUP;
          end
        end
        UPDATE_REQUEST: begin
          if (ptw_req_ready) begin
            state <= UPDATE_WAIT;
          end
        end
        UPDATE_WAIT: begin
          if (ptw_resp_valid) begin
            if (aborted || flush) begin
              state   <= IDLE;
              aborted <= 1'b0;
            end else if (ptw_resp_error) begin
              state <= RESPOND;
            end else if (ptw_resp_data != pte) begin
              // the pte changed under the walk, so walk again
              state <= START;
            end else begin
              state <= LEAF_SETUP;
            end
          end
        end
        LEAF_SETUP: begin
          state <= (|pte_ppn[PTE_PPN_W-1:PAGE_W]) ? RESPOND : LEAF_CHECK;
        end
        LEAF_CHECK: begin
          if (!pmp_uniform && (query_level != 2'd0)) begin
            state <= LEAF_CHECK;
          end else begin
            state <= RESPOND;
          end
        end
        RESPOND: begin
          if (resp_ready) begin
            state <= IDLE;
          end
        end
        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  // datapath
  always_ff @(posedge clk) begin
    case (state)
      IDLE: begin
        vpn    <= req_vpn;
        access <= req_access;
        dirty  <= req_dirty;
        priv   <= req_priv;
        cached <= req_cached;
        cached_level <= req_level;
        cached_table <= req_table;
      end
      START: begin
        translated     <= start_translated;
        page_fault     <= 1'b0;
        access_fault   <= 1'b0;
        second_pass    <= 1'b0;
        entry          <= '0;
        entry.ppn      <= vpn[PAGE_W-1:0];
        entry.identity <= 1'b1;
        entry.r        <= 1'b1;
        entry.w        <= 1'b1;
        entry.x        <= 1'b1;
        entry.a        <= 1'b1;
        entry.d        <= 1'b1;
        entry.io       <= 1'b1;
        level          <= (satp_mode == SatpSv39) ? 2'd2 : 2'd3;
        table_ppn      <= satp_ppn;
        if (cached) begin
          level     <= cached_level;
          table_ppn <= PTE_PPN_W'(cached_table);
        end
        if (!start_translated) begin
          // identity: try one 2 MiB entry first
          query_base    <= vpn[PAGE_W-1:0] & ~level_mask(2'd1);
          query_level   <= 2'd1;
          query_mask    <= level_mask(2'd1);
          query_machine <= (priv == PRIV_M);
        end else begin
          page_fault    <= sv39_bad;
          query_base    <= cached ? cached_table : satp_ppn[PAGE_W-1:0];
          query_level   <= 2'd0;
          query_mask    <= '0;
          query_machine <= 1'b0;
        end
      end
      PTE_CHECK: begin
        pte_writable <= pmp_w;
        if ((|table_ppn[PTE_PPN_W-1:PAGE_W]) || !pmp_r || pmp_io) begin
          access_fault <= 1'b1;
        end
      end
      PTE_WAIT: begin
        if (ptw_resp_valid) begin
          pte          <= ptw_resp_data;
          access_fault <= ptw_resp_error;
        end
      end
      PTE_DECODE: begin
        set_bits <= wanted_bits;
        if (pte_malformed) begin
          page_fault <= 1'b1;
        end else if (pte_pointer) begin
          if ((level == 2'd0) || pte_d || pte_a || pte_u) begin
            page_fault <= 1'b1;
          end
          level       <= level - 2'd1;
          table_ppn   <= pte_ppn;
          query_base  <= pte_ppn[PAGE_W-1:0];
          query_level <= 2'd0;
          query_mask  <= '0;
        end else if (!leaf_allowed || leaf_misaligned) begin
          page_fault <= 1'b1;
        end else if (!adue && (needs_a || needs_d)) begin
          page_fault <= 1'b1;
        end else if ((wanted_bits != '0) && !pte_writable) begin
          access_fault <= 1'b1;
        end
      end
      UPDATE_WAIT: begin
        if (ptw_resp_valid) begin
          access_fault <= ptw_resp_error;
          pte          <= pte | XLEN'(set_bits);
        end
      end
      LEAF_SETUP: begin
        entry.ppn      <= pte_ppn[PAGE_W-1:0];
        entry.level    <= level;
        entry.identity <= 1'b0;
        entry.r        <= pte_r;
        entry.w        <= pte_w;
        entry.x        <= pte_x;
        entry.u        <= pte_u;
        entry.a        <= pte_a;
        entry.d        <= pte_d;
        query_base     <= pte_ppn[PAGE_W-1:0];
        query_level    <= level;
        query_mask     <= level_mask(level);
        query_machine  <= 1'b0;
      end
      LEAF_CHECK: begin
        if (!pmp_uniform && (query_level != 2'd0)) begin
          // not one permission across the superpage: fill the one page
          second_pass <= 1'b1;
          query_base  <= query_base | (vpn[PAGE_W-1:0] & query_mask);
          query_level <= 2'd0;
          query_mask  <= '0;
        end else begin
          entry.ppn   <= query_base;
          entry.level <= query_level;
          entry.split <= second_pass && translated;
          entry.pmp_r <= pmp_r;
          entry.pmp_w <= pmp_w;
          entry.pmp_x <= pmp_x && !pmp_io;
          entry.io    <= pmp_io;
        end
      end
      default: begin
      end
    endcase
  end

  assign req_ready = (state == IDLE) && !flush;

  assign resp_valid = (state == RESPOND) && !flush;
  assign resp_vpn = vpn;
  assign resp_entry = entry;
  assign resp_page_fault = page_fault;
  assign resp_access_fault = access_fault && !page_fault;

  // a pointer is kept only when it leads on without a fault and names a page below 2^40
  assign cache_fill = (state == PTE_DECODE) && !flush && !pte_malformed &&
      pte_pointer && (level != 2'd0) && !pte_d && !pte_a && !pte_u &&
      !(|pte_ppn[PTE_PPN_W-1:PAGE_W]);
  assign cache_level = level - 2'd1;
  assign cache_table = pte_ppn[PAGE_W-1:0];

  assign ptw_req_valid = (state == PTE_READ) || (state == UPDATE_REQUEST);
  assign ptw_req_paddr = {table_ppn[PAGE_W-1:0], vpn_index};
  assign ptw_req_update = (state == UPDATE_REQUEST);
  assign ptw_req_expected = pte;
  assign ptw_req_set_bits = set_bits;

endmodule
