module dgf_lsu_sta
  import dgf_pkg::*;
  import dgf_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // issued pass, with its base from the register file or a write port
    dgf_exec_if.pipe exec,
    input xlen_t [NUM_INT_WB-1:0] int_results,

    input priv_e         ls_priv,
    input logic    [3:0] satp_mode,
    input logic          kill_valid,
    input sq_id_t        kill_sq,
    input logic          flush,
    input logic          head_valid,
    input rob_id_t       head,

    // passes taken again from the store queue
    input  sq_retry_t retry,
    output logic      retry_take,
    input  sq_id_t    sq_head,

    // store-set order
    output logic   [SQ_IDX_W-1:0] pred_query,
    input  logic                  pred_named,
    input  sq_id_t                pred_sq,
    input  logic   [SQ_DEPTH-1:0] addr_known,

    // upper page of the store in SA1
    output logic [SQ_IDX_W-1:0] upper_query,
    input  logic                upper_fault,
    input  logic                upper_page_fault,
    input  logic                upper_io,
    input  logic                upper_clean,

    // dtlb port
    output logic             tlb_valid,
    output logic [VPN_W-1:0] tlb_vpn,
    output logic             tlb_dirty,
    output logic             tlb_reread,
    output logic             tlb_oldest,
    input  logic             tlb_hit,
    input  logic [PPN_W-1:0] tlb_ppn,
    input  logic             tlb_page_fault,
    input  logic             tlb_access_fault,
    input  logic             tlb_dirty_needed,
    input  logic             tlb_io,
    output logic             tlb_fault_taken,

    // SA2: the store queue write and the load queue search
    input  logic                        mark_report,
    output sq_sta_t                     sta_write,
    output logic                        search_valid,
    output logic    [PAGE_OFFSET_W-4:0] search_key,
    output logic    [              7:0] search_lanes,
    output logic    [              7:0] search_hi_lanes,
    output sq_id_t                      search_sq,
    output logic                        searched,
    output logic                        known,
    output logic    [     SQ_IDX_W-1:0] known_sq,

    // completion of the address pass
    output logic       complete,
    output rob_id_t    complete_rob,
    output logic       complete_fault,
    output exc_cause_e complete_cause,
    output xlen_t      complete_tval
);

  function automatic xlen_t int_result(logic [2:0] port, xlen_t [NUM_INT_WB-1:0] results);
    return (int'(port) < NUM_INT_WB) ? results[port] : '0;
  endfunction

  // SA0 adds, SA1 translates, SA2 writes the queue
  typedef struct packed {
    logic               valid;
    store_pass_e        pass;
    logic               ask_dirty;
    logic               ask_reread;
    sq_id_t             sq;
    logic [VADDR_W-1:0] vaddr;
    logic               bad;
    exc_cause_e         cause;
    xlen_t              tval;
    mem_size_e          size;
    logic               atomic;
    amo_op_e            amo;
    rob_id_t            rob;
    preg_t              pdst;
    logic               pdst_valid;
    logic               pred_named;
    sq_id_t             pred_sq;
  } store_stage_t;

  store_stage_t sa0;
  store_stage_t sa1;


  // SA2
  typedef struct packed {
    sq_sta_t    write;
    logic       fault;
    exc_cause_e cause;
    xlen_t      tval;
    sq_id_t     sq;
  } store_result_t;

  store_result_t sa2;
  logic sa2_live;


  xlen_t sta_base;
  xlen_t sta_offset;
  xlen_t sta_sum;

  // an amo carries aq and rl in imm, so its offset is zero
  assign sta_base = exec.src1_bypass ? int_result(exec.src1_port, int_results) : exec.src1;
  assign sta_offset = (exec.uop.f.fu == FU_AMO) ? '0 :
      {{(XLEN - 32) {exec.uop.f.imm[31]}}, exec.uop.f.imm};
  assign sta_sum = sta_base + sta_offset;


  assign retry_take = !exec.valid && retry.valid && !flush;

  // a stored address is in range, so its sign extension is the address as computed
  xlen_t retry_full;
  xlen_t retry_upper;

  assign retry_full  = vaddr_sext('{invalid: 1'b0, addr: retry.vaddr});
  assign retry_upper = next_page(retry_full[XLEN-1:PAGE_OFFSET_W]);

  always_comb begin
    sa0 = '0;
    if (exec.valid) begin
      sa0.valid      = 1'b1;
      sa0.pass       = SPASS_NORMAL;
      sa0.sq         = exec.uop.sq;
      sa0.vaddr      = sta_sum[VADDR_W-1:0];
      sa0.tval       = sta_sum;
      sa0.size       = exec.uop.f.mem_size;
      sa0.atomic     = (exec.uop.f.fu == FU_AMO);
      sa0.amo        = amo_op_e'(exec.uop.f.op[3:0]);
      sa0.rob        = exec.uop.rob;
      sa0.pdst       = exec.uop.pdst;
      sa0.pdst_valid = exec.uop.pdst_valid;
      // the range of the full sum is checked in SA1, off the adder's path
      sa0.bad        = sa0.atomic && misaligned(sta_sum[2:0], sa0.size);
      sa0.cause      = EXC_STORE_MISALIGNED;
    end else if (retry_take) begin
      sa0.valid = 1'b1;
      sa0.pass = retry.pass;
      sa0.ask_dirty = retry.ask_dirty;
      sa0.ask_reread = retry.ask_reread;
      sa0.sq.idx = retry.sq;
      sa0.sq.wrap = (retry.sq >= sq_head.idx) ? sq_head.wrap : !sq_head.wrap;
      // the upper half of a store across a page starts at the next page
      sa0.tval = (retry.pass == SPASS_SPLIT_HI) ? retry_upper : retry_full;
      sa0.vaddr = sa0.tval[VADDR_W-1:0];
      sa0.size = retry.size;
      sa0.atomic = retry.atomic;
      sa0.amo = retry.amo;
      sa0.rob = retry.rob;
      sa0.pdst = retry.pdst;
      sa0.pdst_valid = retry.pdst_valid;
    end
  end

  assign pred_query  = sa0.sq.idx;
  assign upper_query = sa1.sq.idx;

  always_ff @(posedge clk) begin
    if (!rst_n) sa1.valid <= 1'b0;
    else sa1.valid <= sa0.valid && !store_dies(sa0.sq, kill_valid, kill_sq, flush);
    sa1[$bits(store_stage_t)-2:0] <= sa0[$bits(store_stage_t)-2:0];
    sa1.pred_named <= pred_named && ((sa0.pass == SPASS_NORMAL) || (sa0.pass == SPASS_RETRY));
    sa1.pred_sq <= pred_sq;
  end

  // SA1
  logic sa1_live;
  logic sa1_misaligned;
  logic sa1_page_cross;
  logic sa1_first;
  logic sa1_upper;
  logic sa1_lower;
  xlen_t sa1_upper_tval;
  paddr_t sa1_paddr;
  sq_sta_t sa1_result;
  logic sa1_fault;
  exc_cause_e sa1_cause;
  xlen_t sa1_tval;

  logic sa1_bad;
  logic sa1_upper_bad;
  logic sa1_order_wait;

  // an older store of the same set still without its address holds this one back
  assign sa1_order_wait = sa1.pred_named && sq_before(
      sa1.pred_sq, sa1.sq
  ) && !sq_before(
      sa1.pred_sq, sq_head
  ) && !addr_known[sa1.pred_sq.idx] && !(known && (sa2.sq.idx == sa1.pred_sq.idx));

  assign sa1_bad = sa1.bad || ((sa1.pass == SPASS_NORMAL) && out_of_range(
      sa1.tval[XLEN-1:SV39_TOP], ls_priv, satp_mode
  ));
  assign sa1_upper_bad = (sa1.pass == SPASS_SPLIT_HI) && out_of_range(
      sa1.tval[XLEN-1:SV39_TOP], ls_priv, satp_mode
  );
  assign sa1_live = sa1.valid && !store_dies(sa1.sq, kill_valid, kill_sq, flush);
  assign sa1_misaligned = misaligned(sa1.vaddr[2:0], sa1.size);
  assign sa1_page_cross = crosses_page(sa1.vaddr[PAGE_OFFSET_W-1:0], sa1.size);
  assign sa1_first = (sa1.pass == SPASS_NORMAL) || (sa1.pass == SPASS_RETRY);
  assign sa1_upper = (sa1.pass == SPASS_SPLIT_HI);
  assign sa1_lower = (sa1.pass == SPASS_SPLIT_LO);
  assign sa1_upper_tval = next_page(
      {{(XLEN - VADDR_W) {sa1.vaddr[VADDR_W-1]}}, sa1.vaddr[VADDR_W-1:PAGE_OFFSET_W]}
  );
  assign sa1_paddr = {tlb_ppn, sa1.vaddr[PAGE_OFFSET_W-1:0]};

  // the first pass of a store across a page leaves both lookups to the split passes
  assign tlb_valid = sa1.valid && !sa1_bad && !sa1_upper_bad && !sa1_order_wait &&
      !(sa1_page_cross && sa1_first);
  assign tlb_vpn = sa1.vaddr[VADDR_W-1:PAGE_OFFSET_W];
  assign tlb_dirty = sa1.ask_dirty;
  assign tlb_reread = sa1.ask_reread;
  assign tlb_oldest = head_valid && (head == sa1.rob);

  always_comb begin
    sa1_result            = '0;
    sa1_result.valid      = sa1_live;
    sa1_result.sq         = sa1.sq.idx;
    sa1_result.pass       = sa1.pass;
    sa1_result.wait_kind  = STA_NONE;
    sa1_result.addr       = sa1.vaddr;
    sa1_result.size       = sa1.size;
    sa1_result.atomic     = sa1.atomic;
    sa1_result.amo        = sa1.amo;
    sa1_result.rob        = sa1.rob;
    sa1_result.pdst       = sa1.pdst;
    sa1_result.pdst_valid = sa1.pdst_valid;
    sa1_result.io         = tlb_io;
    sa1_fault             = 1'b0;
    sa1_cause             = tlb_page_fault ? EXC_STORE_PAGE : EXC_STORE_ACCESS;
    sa1_tval              = sa1.tval;
    if (sa1_bad) begin
      sa1_fault = 1'b1;
      sa1_cause = sa1.bad ? sa1.cause :
          translating(ls_priv, satp_mode) ? EXC_STORE_PAGE : EXC_STORE_ACCESS;
    end else if (sa1_upper_bad) begin
      // an upper page out of range is kept as its fault, which the lower half's faults precede
      sa1_result.wait_kind     = STA_SPLIT;
      sa1_result.hi_fault      = 1'b1;
      sa1_result.hi_page_fault = translating(ls_priv, satp_mode);
    end else if (sa1_order_wait) begin
      sa1_result.wait_kind = STA_ORDER;
    end else if (sa1_page_cross && sa1_first) begin
      sa1_result.wait_kind = STA_SPLIT;
    end else if (!tlb_hit) begin
      sa1_result.wait_kind = STA_TLB;
    end else if (sa1_upper && (tlb_page_fault || tlb_access_fault)) begin
      // the upper fault is kept and taken only if the lower half passes
      sa1_result.wait_kind     = STA_SPLIT;
      sa1_result.hi_fault      = 1'b1;
      sa1_result.hi_page_fault = tlb_page_fault;
    end else if (tlb_page_fault || tlb_access_fault) begin
      sa1_fault = 1'b1;
    end else if (sa1_upper) begin
      sa1_result.wait_kind = STA_SPLIT;
      sa1_result.addr      = VADDR_W'(sa1_paddr);
      sa1_result.hi_clean  = tlb_dirty_needed;
    end else if (tlb_dirty_needed && !sa1_lower) begin
      sa1_result.wait_kind = STA_DIRTY;
    end else if (tlb_io && (sa1.atomic || sa1_misaligned)) begin
      sa1_fault = 1'b1;
      sa1_cause = EXC_STORE_ACCESS;
    end else if (sa1_lower && upper_fault) begin
      sa1_fault = 1'b1;
      sa1_cause = upper_page_fault ? EXC_STORE_PAGE : EXC_STORE_ACCESS;
      sa1_tval  = sa1_upper_tval;
    end else if (sa1_lower && upper_io) begin
      sa1_fault = 1'b1;
      sa1_cause = EXC_STORE_ACCESS;
      sa1_tval  = sa1_upper_tval;
    end else if (sa1_lower && (tlb_dirty_needed || upper_clean)) begin
      // both pages have passed, so their D bits may now be set
      sa1_result.wait_kind = STA_DIRTY;
      sa1_result.lo_clean  = tlb_dirty_needed;
    end else begin
      sa1_result.done = 1'b1;
      sa1_result.addr = VADDR_W'(sa1_paddr);
    end
    if (sa1_fault) sa1_result.wait_kind = STA_NONE;
  end

  assign tlb_fault_taken = sa1_live && !sa1_bad && tlb_valid && tlb_hit &&
      (tlb_page_fault || tlb_access_fault);

  // SA2

  always_ff @(posedge clk) begin
    if (!rst_n) sa2.write.valid <= 1'b0;
    else sa2.write.valid <= sa1_result.valid;
    sa2.write[$bits(sq_sta_t)-2:0] <= sa1_result[$bits(sq_sta_t)-2:0];
    sa2.fault <= sa1_fault;
    sa2.cause <= sa1_cause;
    sa2.tval  <= sa1_tval;
    sa2.sq    <= sa1.sq;
  end

  assign sa2_live = sa2.write.valid && !store_dies(sa2.sq, kill_valid, kill_sq, flush);
  assign search_key = sa2.write.addr[PAGE_OFFSET_W-1:3];
  assign search_lanes = access_lanes(sa2.write.addr[2:0], sa2.write.size, 1'b0);
  assign search_hi_lanes = access_lanes(sa2.write.addr[2:0], sa2.write.size, 1'b1);
  assign search_valid = sa2_live && sa2.write.done;
  assign search_sq = sa2.sq;
  assign known = search_valid;
  assign known_sq = sa2.sq.idx;
  assign searched = sa2.write.valid && sa2.write.done;
  assign complete = sa2_live && (sa2.fault || (sa2.write.done && !sa2.write.atomic));
  assign complete_rob = sa2.write.rob;
  assign complete_fault = sa2.fault;
  assign complete_cause = sa2.cause;
  assign complete_tval = sa2.tval;

  always_comb begin
    sta_write        = sa2.write;
    sta_write.valid  = sa2_live;
    sta_write.report = complete && mark_report;
  end

endmodule
