module dgf_core
  import dgf_pkg::*;
#(
    parameter logic [PADDR_W-1:0] MAIN0_BASE = MAIN0_BASE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN0_SIZE = MAIN0_SIZE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN1_BASE = MAIN1_BASE_DEFAULT,
    parameter logic [PADDR_W-1:0] MAIN1_SIZE = MAIN1_SIZE_DEFAULT,
    parameter int L2_SETS = 1024
) (
    input logic clk,
    input logic rst_n,

    // axi4 write address
    output logic [  AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [           7:0] axi_awlen,
    output logic [           2:0] axi_awsize,
    output logic [           1:0] axi_awburst,
    output logic                  axi_awlock,
    output logic [           3:0] axi_awcache,
    output logic [           2:0] axi_awprot,
    output logic                  axi_awvalid,
    input  logic                  axi_awready,

    // axi4 write data
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,
    output logic                  axi_wvalid,
    input  logic                  axi_wready,

    // axi4 write response
    input  logic [AXI_ID_W-1:0] axi_bid,
    input  logic [         1:0] axi_bresp,
    input  logic                axi_bvalid,
    output logic                axi_bready,

    // axi4 read address
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [           7:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic                  axi_arlock,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    output logic                  axi_arvalid,
    input  logic                  axi_arready,

    // axi4 read data
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    input  logic                  axi_rlast,
    input  logic                  axi_rvalid,
    output logic                  axi_rready,

    // interrupts and time
    input logic        msip,
    input logic        mtip,
    input logic        meip,
    input logic        seip,
    input logic [63:0] mtime,

    input logic [PADDR_W-1:0] reset_vector,
    input logic [       63:0] hart_id
);

  // front end
  dgf_ftq_if ftq ();
  dgf_packet_if packet ();
  dgf_predict_if predict ();
  dgf_macro_if macro_ops ();
  dgf_renamed_if renamed ();

  // allocation and issue
  dgf_dispatch_if dispatch ();
  dgf_rob_alloc_if rob_alloc ();
  dgf_lsq_alloc_if lsq_alloc ();
  dgf_ready_if ready ();
  dgf_wakeup_if wakeup ();

  // pipes
  dgf_exec_if exec_alu0 ();
  dgf_exec_if exec_alu1 ();
  dgf_exec_if exec_alubr ();
  dgf_exec_if exec_muldiv ();
  dgf_exec_if exec_i2f ();
  dgf_exec_if exec_ld ();
  dgf_exec_if exec_sta ();
  dgf_exec_if exec_std ();
  dgf_exec_if exec_fp0 ();
  dgf_exec_if exec_fp1 ();

  // write ports
  dgf_wb_if wb_alu0 ();
  dgf_wb_if wb_alu1 ();
  dgf_wb_if wb_alubr ();
  dgf_wb_if wb_ld ();
  dgf_wb_if wb_shared ();
  dgf_wb_if wb_fp1_int ();
  dgf_wb_if wb_fp0 ();
  dgf_wb_if wb_fp1 ();
  dgf_wb_if wb_ld_fp ();

  // completion
  dgf_complete_if done_alu0 ();
  dgf_complete_if done_alu1 ();
  dgf_complete_if done_alubr ();
  dgf_complete_if done_muldiv ();
  dgf_complete_if done_ld ();
  dgf_complete_if done_st ();
  dgf_complete_if done_fp0 ();
  dgf_complete_if done_fp1 ();

  // control
  dgf_branch_if branch ();
  dgf_commit_if commit ();
  dgf_flush_if flush ();
  dgf_csr_if csr ();
  dgf_csr_access_if csr_access ();
  dgf_fence_if fence ();
  dgf_event_if events ();
  dgf_trace_if trace ();

  // memory
  dgf_dcache_if dcache ();
  dgf_tlb_if itlb ();
  dgf_tlb_if dtlb ();
  dgf_ptw_if ptw ();
  dgf_mem_if icache_mem ();
  dgf_mem_if dcache_mem ();
  dgf_buserr_if dcache_buserr ();
  dgf_buserr_if l2_buserr ();
  dgf_axi_if axi ();

  dgf_fetch u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .reset_vector(reset_vector),
      .ftq         (ftq.fetch),
      .predict     (predict.fetch),
      .branch      (branch.sink),
      .commit      (commit.sink),
      .flush       (flush.sink),
      .fence       (fence.fetch),
      .events      (events.fetch)
  );

  dgf_icache #(
      .MAIN0_BASE(MAIN0_BASE),
      .MAIN0_SIZE(MAIN0_SIZE),
      .MAIN1_BASE(MAIN1_BASE),
      .MAIN1_SIZE(MAIN1_SIZE)
  ) u_icache (
      .clk   (clk),
      .rst_n (rst_n),
      .ftq   (ftq.icache),
      .packet(packet.icache),
      .mem   (icache_mem.l1),
      .itlb  (itlb.tlb),
      .csr   (csr.sink),
      .fence (fence.icache),
      .events(events.icache)
  );

  dgf_decode u_decode (
      .clk    (clk),
      .rst_n  (rst_n),
      .packet (packet.decode),
      .predict(predict.decode),
      .macro  (macro_ops.source),
      .branch (branch.sink),
      .flush  (flush.sink),
      .csr    (csr.sink)
  );

  dgf_rename u_rename (
      .clk    (clk),
      .rst_n  (rst_n),
      .macro  (macro_ops.sink),
      .renamed(renamed.source),
      .ready  (ready.sink),
      .commit (commit.sink),
      .branch (branch.sink),
      .flush  (flush.sink)
  );

  dgf_dispatch u_dispatch (
      .clk      (clk),
      .rst_n    (rst_n),
      .renamed  (renamed.sink),
      .dispatch (dispatch.dispatch),
      .rob_alloc(rob_alloc.dispatch),
      .lsq_alloc(lsq_alloc.dispatch),
      .ready    (ready.sink),
      .branch   (branch.sink),
      .flush    (flush.sink),
      .events   (events.dispatch)
  );

  dgf_issue u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .dispatch   (dispatch.issue),
      .ready      (ready.source),
      .wakeup     (wakeup.issue),
      .exec_alu0  (exec_alu0.issue),
      .exec_alu1  (exec_alu1.issue),
      .exec_alubr (exec_alubr.issue),
      .exec_muldiv(exec_muldiv.issue),
      .exec_i2f   (exec_i2f.issue),
      .exec_ld    (exec_ld.issue),
      .exec_sta   (exec_sta.issue),
      .exec_std   (exec_std.issue),
      .exec_fp0   (exec_fp0.issue),
      .exec_fp1   (exec_fp1.issue),
      .wb_alu0    (wb_alu0.sink),
      .wb_alu1    (wb_alu1.sink),
      .wb_alubr   (wb_alubr.sink),
      .wb_ld      (wb_ld.sink),
      .wb_shared  (wb_shared.sink),
      .wb_fp0     (wb_fp0.sink),
      .wb_fp1     (wb_fp1.sink),
      .wb_ld_fp   (wb_ld_fp.sink),
      .commit     (commit.sink),
      .branch     (branch.sink),
      .flush      (flush.sink)
  );

  dgf_intex u_intex (
      .clk        (clk),
      .rst_n      (rst_n),
      .exec_alu0  (exec_alu0.pipe),
      .exec_alu1  (exec_alu1.pipe),
      .exec_alubr (exec_alubr.pipe),
      .exec_muldiv(exec_muldiv.pipe),
      .wb_alu0    (wb_alu0.source),
      .wb_alu1    (wb_alu1.source),
      .wb_alubr   (wb_alubr.source),
      .wb_shared  (wb_shared.source),
      .wb_fp1_int (wb_fp1_int.sink),
      .wb_ld      (wb_ld.sink),
      .done_alu0  (done_alu0.source),
      .done_alu1  (done_alu1.source),
      .done_alubr (done_alubr.source),
      .done_muldiv(done_muldiv.source),
      .branch     (branch.source),
      .csr_access (csr_access.pipe),
      .wakeup     (wakeup.intdiv),
      .flush      (flush.sink)
  );

  dgf_fpu u_fpu (
      .clk       (clk),
      .rst_n     (rst_n),
      .exec_fp0  (exec_fp0.pipe),
      .exec_fp1  (exec_fp1.pipe),
      .exec_i2f  (exec_i2f.pipe),
      .wb_fp0    (wb_fp0.source),
      .wb_fp1    (wb_fp1.source),
      .wb_fp1_int(wb_fp1_int.source),
      .wb_ld_fp  (wb_ld_fp.sink),
      .wb_alu0   (wb_alu0.sink),
      .wb_alu1   (wb_alu1.sink),
      .wb_alubr  (wb_alubr.sink),
      .wb_ld     (wb_ld.sink),
      .wb_shared (wb_shared.sink),
      .done_fp0  (done_fp0.source),
      .done_fp1  (done_fp1.source),
      .wakeup    (wakeup.fpdiv),
      .csr       (csr.sink),
      .branch    (branch.sink),
      .flush     (flush.sink)
  );

  dgf_lsu #(
      .MAIN0_BASE(MAIN0_BASE),
      .MAIN0_SIZE(MAIN0_SIZE),
      .MAIN1_BASE(MAIN1_BASE),
      .MAIN1_SIZE(MAIN1_SIZE)
  ) u_lsu (
      .clk      (clk),
      .rst_n    (rst_n),
      .lsq_alloc(lsq_alloc.lsu),
      .exec_ld  (exec_ld.pipe),
      .exec_sta (exec_sta.pipe),
      .exec_std (exec_std.pipe),
      .wb_ld    (wb_ld.source),
      .wb_ld_fp (wb_ld_fp.source),
      .wb_alu0  (wb_alu0.sink),
      .wb_alu1  (wb_alu1.sink),
      .wb_alubr (wb_alubr.sink),
      .wb_shared(wb_shared.sink),
      .wb_fp0   (wb_fp0.sink),
      .wb_fp1   (wb_fp1.sink),
      .done_ld  (done_ld.source),
      .done_st  (done_st.source),
      .wakeup   (wakeup.lsu),
      .dcache   (dcache.lsu),
      .dtlb     (dtlb.tlb),
      .commit   (commit.sink),
      .branch   (branch.sink),
      .flush    (flush.sink),
      .fence    (fence.lsu),
      .csr      (csr.sink),
      .trace    (trace.lsu),
      .events   (events.lsu)
  );

  dgf_dcache u_dcache (
      .clk   (clk),
      .rst_n (rst_n),
      .lsu   (dcache.dcache),
      .ptw   (ptw.dcache),
      .mem   (dcache_mem.l1),
      .fence (fence.dcache),
      .buserr(dcache_buserr.source),
      .events(events.dcache)
  );

  dgf_mmu #(
      .MAIN0_BASE(MAIN0_BASE),
      .MAIN0_SIZE(MAIN0_SIZE),
      .MAIN1_BASE(MAIN1_BASE),
      .MAIN1_SIZE(MAIN1_SIZE)
  ) u_mmu (
      .clk  (clk),
      .rst_n(rst_n),
      .itlb (itlb.mmu),
      .dtlb (dtlb.mmu),
      .ptw  (ptw.walker),
      .csr   (csr.sink),
      .fence (fence.mmu),
      .events(events.mmu)
  );

  dgf_l2 #(
      .SETS(L2_SETS)
  ) u_l2 (
      .clk   (clk),
      .rst_n (rst_n),
      .icache(icache_mem.l2),
      .dcache(dcache_mem.l2),
      .axi   (axi.master),
      .buserr(l2_buserr.source),
      .events(events.l2)
  );

  dgf_rob u_rob (
      .clk          (clk),
      .rst_n        (rst_n),
      .rob_alloc    (rob_alloc.rob),
      .done_alu0    (done_alu0.rob_side),
      .done_alu1    (done_alu1.rob_side),
      .done_alubr   (done_alubr.rob_side),
      .done_muldiv  (done_muldiv.rob_side),
      .done_ld      (done_ld.rob_side),
      .done_st      (done_st.rob_side),
      .done_fp0     (done_fp0.rob_side),
      .done_fp1     (done_fp1.rob_side),
      .branch       (branch.sink),
      .commit       (commit.rob),
      .flush        (flush.rob),
      .csr          (csr.rob),
      .csr_access   (csr_access.rob),
      .fence        (fence.rob),
      .dcache_buserr(dcache_buserr.rob),
      .l2_buserr    (l2_buserr.rob),
      .events       (events.rob),
      .trace        (trace.rob),
      .msip         (msip),
      .mtip         (mtip),
      .meip         (meip),
      .seip         (seip),
      .mtime        (mtime),
      .hart_id      (hart_id)
  );

  // axi port
  assign axi_awid = axi.awid;
  assign axi_awaddr = axi.awaddr;
  assign axi_awlen = axi.awlen;
  assign axi_awsize = axi.awsize;
  assign axi_awburst = axi.awburst;
  assign axi_awlock = axi.awlock;
  assign axi_awcache = axi.awcache;
  assign axi_awprot = axi.awprot;
  assign axi_awvalid = axi.awvalid;
  assign axi.awready = axi_awready;
  assign axi_wdata = axi.wdata;
  assign axi_wstrb = axi.wstrb;
  assign axi_wlast = axi.wlast;
  assign axi_wvalid = axi.wvalid;
  assign axi.wready = axi_wready;
  assign axi.bid = axi_bid;
  assign axi.bresp = axi_bresp;
  assign axi.bvalid = axi_bvalid;
  assign axi_bready = axi.bready;
  assign axi_arid = axi.arid;
  assign axi_araddr = axi.araddr;
  assign axi_arlen = axi.arlen;
  assign axi_arsize = axi.arsize;
  assign axi_arburst = axi.arburst;
  assign axi_arlock = axi.arlock;
  assign axi_arcache = axi.arcache;
  assign axi_arprot = axi.arprot;
  assign axi_arvalid = axi.arvalid;
  assign axi.arready = axi_arready;
  assign axi.rid = axi_rid;
  assign axi.rdata = axi_rdata;
  assign axi.rresp = axi_rresp;
  assign axi.rlast = axi_rlast;
  assign axi.rvalid = axi_rvalid;
  assign axi_rready = axi.rready;

endmodule
