module dgf_issue
  import dgf_pkg::*;
  import dgf_issue_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dgf_dispatch_if.issue dispatch,
    dgf_ready_if.source   ready,
    dgf_wakeup_if.issue   wakeup,

    dgf_exec_if.issue exec_alu0,
    dgf_exec_if.issue exec_alu1,
    dgf_exec_if.issue exec_alubr,
    dgf_exec_if.issue exec_muldiv,
    dgf_exec_if.issue exec_i2f,
    dgf_exec_if.issue exec_ld,
    dgf_exec_if.issue exec_sta,
    dgf_exec_if.issue exec_std,
    dgf_exec_if.issue exec_fp0,
    dgf_exec_if.issue exec_fp1,

    dgf_wb_if.sink wb_alu0,
    dgf_wb_if.sink wb_alu1,
    dgf_wb_if.sink wb_alubr,
    dgf_wb_if.sink wb_ld,
    dgf_wb_if.sink wb_shared,
    dgf_wb_if.sink wb_fp0,
    dgf_wb_if.sink wb_fp1,
    dgf_wb_if.sink wb_ld_fp,

    dgf_commit_if.sink commit,
    dgf_branch_if.sink branch,
    dgf_flush_if.sink  flush
);


  // queue sizes, indexed by pipe
  localparam int Depth[NUM_PIPES] = '{8, 8, 8, 8, 8, 10, 8, 8};

  // write ports each pipe can take in EX: intex and the lsu take every port, the fpu only
  // the fp ports
  localparam logic [NUM_INT_WB-1:0] IntExAll = '1;
  localparam logic [NUM_FP_WB-1:0] FpExAll = '1;

  // helpers read a few fields of a micro-op
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic dies(brmask_t mask, brmask_t kill, logic flush_now);
    return flush_now || |(mask & kill);
  endfunction

  function automatic logic int_dest(uop_t u);
    return u.pdst_valid && !u.pdst_fp;
  endfunction

  function automatic logic fp_dest(uop_t u);
    return u.pdst_valid && u.pdst_fp;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  brmask_t kill_mask;
  assign kill_mask = (branch.valid && branch.mispredict) ? brmask_t'(1) << branch.tag : '0;

  // write ports as seen this cycle
  logic  [NUM_INT_WB-1:0] int_wb_valid;
  preg_t [NUM_INT_WB-1:0] int_wb_pdst;
  xlen_t [NUM_INT_WB-1:0] int_wb_data;
  logic  [ NUM_FP_WB-1:0] fp_wb_valid;
  preg_t [ NUM_FP_WB-1:0] fp_wb_pdst;
  xlen_t [ NUM_FP_WB-1:0] fp_wb_data;

  always_comb begin
    int_wb_valid[IWB_ALU0]   = wb_alu0.valid;
    int_wb_pdst[IWB_ALU0]    = wb_alu0.pdst;
    int_wb_data[IWB_ALU0]    = wb_alu0.data;
    int_wb_valid[IWB_ALU1]   = wb_alu1.valid;
    int_wb_pdst[IWB_ALU1]    = wb_alu1.pdst;
    int_wb_data[IWB_ALU1]    = wb_alu1.data;
    int_wb_valid[IWB_ALUBR]  = wb_alubr.valid;
    int_wb_pdst[IWB_ALUBR]   = wb_alubr.pdst;
    int_wb_data[IWB_ALUBR]   = wb_alubr.data;
    int_wb_valid[IWB_LD]     = wb_ld.valid;
    int_wb_pdst[IWB_LD]      = wb_ld.pdst;
    int_wb_data[IWB_LD]      = wb_ld.data;
    int_wb_valid[IWB_SHARED] = wb_shared.valid;
    int_wb_pdst[IWB_SHARED]  = wb_shared.pdst;
    int_wb_data[IWB_SHARED]  = wb_shared.data;
    fp_wb_valid[FWB_FP0]     = wb_fp0.valid;
    fp_wb_pdst[FWB_FP0]      = wb_fp0.pdst;
    fp_wb_data[FWB_FP0]      = wb_fp0.data;
    fp_wb_valid[FWB_FP1]     = wb_fp1.valid;
    fp_wb_pdst[FWB_FP1]      = wb_fp1.pdst;
    fp_wb_data[FWB_FP1]      = wb_fp1.data;
    fp_wb_valid[FWB_LD]      = wb_ld_fp.valid;
    fp_wb_pdst[FWB_LD]       = wb_ld_fp.pdst;
    fp_wb_data[FWB_LD]       = wb_ld_fp.data;
  end

  // wakeups and cancels
  wake_t   [      INT_WAKES-1:0] int_wake;
  wake_t   [       FP_WAKES-1:0] fp_wake;
  wake_t   [QUEUE_INT_WAKES-1:0] queue_int_wake;
  wake_t   [QUEUE_INT_WAKES-1:0] int_wake_last;
  wake_t   [       FP_WAKES-1:0] fp_wake_last;
  cancel_t [    INT_CANCELS-1:0] int_cancel;
  cancel_t                       fp_cancel;
  cancel_t                       load_cancel;

  // select
  logic [    LANES-1:0]                                sel_valid;
  logic [    LANES-1:0][QUEUE_INDEX_W-1:0]             sel_index;
  uop_t [    LANES-1:0]                                sel_uop;
  logic [    LANES-1:0][         SRCS-1:0][       1:0] sel_age;
  logic [    LANES-1:0][         SRCS-1:0][PORT_W-1:0] sel_port;
  logic [    LANES-1:0][         SRCS-1:0]             sel_cancel;
  logic [    LANES-1:0]                                sel_kill;
  logic [    LANES-1:0][         SRCS-1:0]             sel_reads;
  uop_t [    LANES-1:0]                                check_uop;
  logic [    LANES-1:0]                                sel_wake;
  preg_t [   LANES-1:0]                                sel_pdst;
  logic [    LANES-1:0][QUEUE_INDEX_W-1:0]             check_index;
  logic [    LANES-1:0][         SRCS-1:0]             check_load_cancel;
  logic [    LANES-1:0]                                select_block;
  logic [    LANES-1:0]                                rearm_valid;
  logic [    LANES-1:0]                                retry_valid;
  logic [    LANES-1:0]                                release_valid;
  logic [    LANES-1:0]                                release_hold;
  logic [    LANES-1:0][QUEUE_INDEX_W-1:0]             rearm_index;
  logic [    LANES-1:0][QUEUE_INDEX_W-1:0]             retry_index;
  logic [    LANES-1:0][QUEUE_INDEX_W-1:0]             release_index;

  // only the mul-div queue's requests reach the fp1 queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PIPES-1:0]                                want_int_long;
  logic [NUM_PIPES-1:0]                                want_fp_long;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PIPES-1:0]                                divide_ok;
  logic [NUM_PIPES-1:0]                                int_short_ok;
  logic [NUM_PIPES-1:0]                                int_long_ok;
  logic [NUM_PIPES-1:0]                                fp_short_ok;
  logic [NUM_PIPES-1:0]                                fp_long_ok;

  // RF1 and RF2 carry only what they use; EX takes the rest from the entry
  logic [    LANES-1:0][QUEUE_INDEX_W-1:0]             payload_index;
  uop_t [    LANES-1:0]                                payload_uop;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic uop_t narrow(uop_t u);
    uop_t t;
    t = '0;
    t.f.fu = u.f.fu;
    t.f.op = u.f.op;
    t.part = u.part;
    t.psrc1 = u.psrc1;
    t.psrc1_valid = u.psrc1_valid;
    t.psrc1_fp = u.psrc1_fp;
    t.psrc2 = u.psrc2;
    t.psrc2_valid = u.psrc2_valid;
    t.psrc2_fp = u.psrc2_fp;
    t.psrc3 = u.psrc3;
    t.psrc3_valid = u.psrc3_valid;
    t.pdst = u.pdst;
    t.pdst_valid = u.pdst_valid;
    t.pdst_fp = u.pdst_fp;
    t.rob = u.rob;
    t.brmask = u.brmask;
    return t;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar q = 0; q < NUM_PIPES; q++) begin : g_queue
    localparam int Selects = (q == PIPE_ST) ? 2 : 1;
    localparam int FirstLane = (q <= PIPE_ST) ? q : q + 1;
    localparam logic [NUM_INT_WB-1:0] IntEx = (q == PIPE_FP0 || q == PIPE_FP1) ? '0 : IntExAll;
    localparam logic [NUM_FP_WB-1:0] FpEx = FpExAll;

    logic [Selects-1:0]                                valid;
    logic [Selects-1:0][QUEUE_INDEX_W-1:0]             index;
    uop_t [Selects-1:0]                                uop;
    logic [Selects-1:0][         SRCS-1:0][       1:0] age;
    logic [Selects-1:0][         SRCS-1:0][PORT_W-1:0] port;
    logic [Selects-1:0][         SRCS-1:0]             cancel;
    logic [Selects-1:0]                                kill;
    logic [Selects-1:0][         SRCS-1:0]             reads;
    uop_t [Selects-1:0]                                check;
    logic [Selects-1:0]                                wake;
    preg_t [Selects-1:0]                               pdst;

    uop_t [Selects-1:0]                                payload;

    dgf_issue_queue #(
        .PIPE        (pipe_e'(q)),
        .DEPTH       (Depth[q]),
        .SELECTS     (Selects),
        .INT_EX_PORTS(IntEx),
        .FP_EX_PORTS (FpEx)
    ) u_queue (
        .clk          (clk),
        .rst_n        (rst_n),
        .write_valid  (dispatch.valid[q]),
        .write_uop    (dispatch.uop[q]),
        .used         (dispatch.used[q]),
        .free         (dispatch.free[q]),
        .int_wake     (queue_int_wake),
        .fp_wake      (fp_wake),
        .int_wake_last(int_wake_last),
        .fp_wake_last (fp_wake_last),
        .int_cancel   (int_cancel),
        .fp_cancel    (fp_cancel),
        .load_cancel  (load_cancel),
        .select_block (select_block[FirstLane+:Selects]),
        .head_valid   (commit.head_valid),
        .head         (commit.head),
        .divide_ok    (divide_ok[q]),
        .int_short_ok (int_short_ok[q]),
        .int_long_ok  (int_long_ok[q]),
        .fp_short_ok  (fp_short_ok[q]),
        .fp_long_ok   (fp_long_ok[q]),
        .want_int_long(want_int_long[q]),
        .want_fp_long (want_fp_long[q]),
        .select_valid (valid),
        .select_index (index),
        .select_uop   (uop),
        .select_age   (age),
        .select_port  (port),
        .select_cancel(cancel),
        .select_kill  (kill),
        .select_reads (reads),
        .check_uop    (check),
        .select_wake  (wake),
        .select_pdst  (pdst),
        .check_index  (check_index[FirstLane+:Selects]),
        .check_load_cancel(check_load_cancel[FirstLane+:Selects]),
        .payload_index(payload_index[FirstLane+:Selects]),
        .payload_uop  (payload),
        .rearm_valid  (rearm_valid[FirstLane+:Selects]),
        .rearm_index  (rearm_index[FirstLane+:Selects]),
        .retry_valid  (retry_valid[FirstLane+:Selects]),
        .retry_index  (retry_index[FirstLane+:Selects]),
        .release_valid(release_valid[FirstLane+:Selects]),
        .release_hold (release_hold[FirstLane+:Selects]),
        .release_index(release_index[FirstLane+:Selects]),
        .branch       (branch),
        .flush        (flush)
    );


    for (genvar k = 0; k < Selects; k++) begin : g_lane
      assign payload_uop[FirstLane+k] = payload[k];
      assign sel_valid[FirstLane+k] = valid[k];
      assign sel_index[FirstLane+k] = index[k];
      assign sel_uop[FirstLane+k] = uop[k];
      assign sel_age[FirstLane+k] = age[k];
      assign sel_port[FirstLane+k] = port[k];
      assign sel_cancel[FirstLane+k] = cancel[k];
      assign sel_kill[FirstLane+k] = kill[k];
      assign sel_reads[FirstLane+k] = reads[k];
      assign check_uop[FirstLane+k] = check[k];
      assign sel_wake[FirstLane+k] = wake[k];
      assign sel_pdst[FirstLane+k] = pdst[k];
    end
  end

  // stage registers
  lane_op_t [       LANES-1:0]                       is_op;
  lane_op_t [       LANES-1:0]                       rf1_q;
  lane_op_t [       LANES-1:0]                       rf2_q;
  lane_op_t [       LANES-1:0]                       rf1_d;
  lane_op_t [       LANES-1:0]                       rf2_d;

  logic     [SHARED_LANES-1:0][     1:0][PORT_W-1:0] rf2_read_port_q;
  preg_t    [SHARED_PORTS-1:0]                       port_addr_q;

  logic     [       LANES-1:0]                       ex_valid_q;
  uop_t     [       LANES-1:0]                       ex_uop_q;
  xlen_t    [       LANES-1:0][SRCS-1:0]             ex_src_q;
  logic     [       LANES-1:0][SRCS-1:0]             ex_bypass_q;
  logic     [       LANES-1:0][SRCS-1:0][PORT_W-1:0] ex_port_q;
  logic     [       LANES-1:0]                       ex_valid_d;
  uop_t     [       LANES-1:0]                       ex_uop_d;
  xlen_t    [       LANES-1:0][SRCS-1:0]             ex_src_d;

  // RF1 reads the fields it uses from the entry, which keeps the select's fanout short in IS.
  // The unit and the ROB id are carried from IS, because the divider and write-slot checks of
  // the next select and the port allocation, whose denials cancel in the queues, depend on them.
  lane_op_t [LANES-1:0] rf1_op;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      check_index[l]   = rf1_q[l].index;
      payload_index[l] = rf2_q[l].index;
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      rf1_op[l]     = rf1_q[l];
      rf1_op[l].uop = narrow(check_uop[l]);
      rf1_op[l].uop.f.fu = rf1_q[l].uop.f.fu;
      rf1_op[l].uop.rob = rf1_q[l].uop.rob;
    end
  end

  // IS: operand sources, and a micro-op whose bypassed producer is cancelled
  // this cycle is marked dead and dropped in RF1
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      is_op[l].valid = sel_valid[l];
      is_op[l].dead  = 1'b0;
      is_op[l].index = sel_index[l];
      is_op[l].uop   = '0;
      is_op[l].uop.f.fu = sel_uop[l].f.fu;
      is_op[l].uop.rob = sel_uop[l].rob;
      is_op[l].port  = sel_port[l];
      for (int s = 0; s < SRCS; s++) begin
        if (!sel_reads[l][s]) begin
          is_op[l].kind[s] = SRC_NONE;
        end else if (sel_age[l][s] == AGE_EX) begin
          is_op[l].kind[s] = SRC_EX;
        end else if (sel_age[l][s] == AGE_RF2) begin
          is_op[l].kind[s] = SRC_RF2;
        end else begin
          is_op[l].kind[s] = SRC_FILE;
        end
        // the queue compares the entry's own sources with this cycle's cancels
        if ((is_op[l].kind[s] == SRC_EX || is_op[l].kind[s] == SRC_RF2) && sel_cancel[l][s]) begin
          is_op[l].dead = 1'b1;
        end
      end
    end
  end

  // RF1: read-port allocation
  logic    [SHARED_LANES-1:0]                  alloc_valid;
  rob_id_t [SHARED_LANES-1:0]                  alloc_rob;
  logic    [SHARED_LANES-1:0][1:0]             alloc_need;
  preg_t   [SHARED_LANES-1:0][1:0]             alloc_preg;
  logic    [SHARED_LANES-1:0]                  granted;
  logic    [SHARED_LANES-1:0][1:0][PORT_W-1:0] read_port;
  preg_t   [SHARED_PORTS-1:0]                  port_addr;

  always_comb begin
    for (int l = 0; l < SHARED_LANES; l++) begin
      alloc_valid[l] = rf1_op[l].valid && !rf1_op[l].dead;
      alloc_rob[l]   = rf1_op[l].uop.rob;
      for (int s = 0; s < 2; s++) begin
        alloc_need[l][s] = rf1_op[l].kind[s] == SRC_FILE;
        alloc_preg[l][s] = src_preg(rf1_op[l].uop, s);
      end
    end
  end

  dgf_issue_ports u_ports (
      .valid    (alloc_valid),
      .rob      (alloc_rob),
      .need     (alloc_need),
      .preg     (alloc_preg),
      .granted  (granted),
      .port     (read_port),
      .port_addr(port_addr)
  );

  logic [LANES-1:0] squash_rf1;
  logic [LANES-1:0] kill_rf1;
  logic [LANES-1:0] kill_rf2;
  logic [LANES-1:0] squash_rf2;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic load_hit;
      load_hit = 1'b0;
      for (int s = 0; s < SRCS; s++) begin
        if (rf1_op[l].kind[s] == SRC_EX || rf1_op[l].kind[s] == SRC_RF2) begin
          load_hit |= check_load_cancel[l][s];
        end
      end
      kill_rf1[l] = rf1_op[l].valid && dies(rf1_op[l].uop.brmask, kill_mask, flush.valid);
      squash_rf1[l] = rf1_op[l].valid &&
          (rf1_op[l].dead || load_hit || (l < SHARED_LANES && !granted[l]));
      rearm_valid[l] = squash_rf1[l] && !kill_rf1[l];
      rearm_index[l] = rf1_op[l].index;
      rf2_d[l] = rf1_op[l];
      rf2_d[l].valid = rf1_op[l].valid && !squash_rf1[l] && !kill_rf1[l];
      rf2_d[l].uop.brmask = clear_tag(rf1_op[l].uop.brmask, branch.valid, branch.tag);

      kill_rf2[l] = rf2_q[l].valid && dies(rf2_q[l].uop.brmask, kill_mask, flush.valid);
      squash_rf2[l] = (l == LANE_LD) && rf2_q[l].valid && wakeup.replay_announce;
      retry_valid[l] = squash_rf2[l] && !kill_rf2[l];
      retry_index[l] = rf2_q[l].index;
      release_valid[l] = rf2_q[l].valid && !kill_rf2[l];
      release_hold[l] = squash_rf2[l];
      release_index[l] = rf2_q[l].index;

      rf1_d[l] = is_op[l];
      rf1_d[l].valid = is_op[l].valid && !sel_kill[l];
    end
  end

  // cancels: a load miss, and single-cycle micro-ops dropped in RF1 after
  // they woke their dependents in IS
  always_comb begin
    load_cancel.valid = wakeup.load_cancel && !wakeup.load_cancel_fp;
    load_cancel.pdst = wakeup.load_cancel_pdst;
    fp_cancel.valid = wakeup.load_cancel && wakeup.load_cancel_fp;
    fp_cancel.pdst = wakeup.load_cancel_pdst;
  end

  always_comb begin
    int_cancel[0] = load_cancel;
    for (int l = 0; l < 3; l++) begin
      int_cancel[1+l].valid = squash_rf1[l] && int_dest(rf1_op[l].uop) &&
          rf1_op[l].uop.f.fu != FU_CSR;
      int_cancel[1+l].pdst = rf1_op[l].uop.pdst;
    end
  end

  // RF2: file reads and bypass capture
  dgf_issue_read u_read (
      .clk         (clk),
      .rf2         (rf2_q),
      .read_port   (rf2_read_port_q),
      .port_addr   (port_addr_q),
      .int_wb_valid(int_wb_valid),
      .int_wb_pdst (int_wb_pdst),
      .int_wb_data (int_wb_data),
      .fp_wb_valid (fp_wb_valid),
      .fp_wb_pdst  (fp_wb_pdst),
      .fp_wb_data  (fp_wb_data),
      .operand     (ex_src_d)
  );

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ex_valid_d[l] = rf2_q[l].valid && !squash_rf2[l] && !kill_rf2[l];
      ex_uop_d[l] = payload_uop[l];
      ex_uop_d[l].brmask = clear_tag(payload_uop[l].brmask, branch.valid, branch.tag);
    end
  end

  // divider write slots and the shared write ports' reservations
  logic int_div_grant;
  logic fp_div_grant;
  logic div_in_flight;
  logic fdiv_in_flight;
  logic csr_bubble_q;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic lane_has(lane_op_t op, fu_e fu);
    return op.valid && op.uop.f.fu == fu;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [2:0] divides;
  logic [2:0] fp_divides;
  assign divides[0] = lane_has(rf1_op[LANE_MULDIV], FU_DIV);
  assign divides[1] = lane_has(rf2_q[LANE_MULDIV], FU_DIV);
  assign divides[2] = ex_valid_q[LANE_MULDIV] && ex_uop_q[LANE_MULDIV].f.fu == FU_DIV;
  assign fp_divides[0] = lane_has(rf1_op[LANE_FP1], FU_FDIV);
  assign fp_divides[1] = lane_has(rf2_q[LANE_FP1], FU_FDIV);
  assign fp_divides[2] = ex_valid_q[LANE_FP1] && ex_uop_q[LANE_FP1].f.fu == FU_FDIV;
  assign div_in_flight = |divides;
  assign fdiv_in_flight = |fp_divides;

  dgf_issue_slots u_slots (
      .clk            (clk),
      .rst_n          (rst_n),
      .int_div_request(wakeup.int_div_request),
      .fp_div_request (wakeup.fp_div_request),
      .fp_div_to_int  (wakeup.fp_div_to_int),
      .int_div_grant  (int_div_grant),
      .fp_div_grant   (fp_div_grant),
      .muldiv_busy    (exec_muldiv.busy || div_in_flight),
      .fp1_busy       (exec_fp1.busy || fdiv_in_flight),
      .muldiv_valid   (sel_valid[LANE_MULDIV]),
      .muldiv_fu      (sel_uop[LANE_MULDIV].f.fu),
      .fp1_valid      (sel_valid[LANE_FP1]),
      .fp1_fu         (sel_uop[LANE_FP1].f.fu),
      .fp1_int_dest   (int_dest(sel_uop[LANE_FP1])),
      .muldiv_want_int(want_int_long[PIPE_MULDIV]),
      .muldiv_want_fp (want_fp_long[PIPE_MULDIV]),
      .divide_ok      (divide_ok),
      .int_short_ok   (int_short_ok),
      .int_long_ok    (int_long_ok),
      .fp_short_ok    (fp_short_ok),
      .fp_long_ok     (fp_long_ok)
  );

  assign wakeup.int_div_grant = int_div_grant;
  assign wakeup.fp_div_grant  = fp_div_grant;

  always_comb begin
    select_block = '0;
    select_block[LANE_ALUBR] = csr_bubble_q;
  end

  // wakeups: single-cycle micro-ops wake in IS, csr reads in RF1, the rest
  // four cycles before their write
  logic  [1:0] int_div_wake_q;
  preg_t [1:0] int_div_pdst_q;
  logic  [1:0] fp_div_wake_q;
  logic  [1:0] fp_div_to_int_q;
  preg_t [1:0] fp_div_pdst_q;
  logic        fp0_late_valid_q;
  uop_t        fp0_late_uop_q;
  logic        replay_q;
  preg_t       replay_pdst_q;
  logic        replay_fp_q;

  // events that wake a destination this cycle
  logic        csr_wake;
  logic        mul_wake;
  logic        i2f_wake;
  logic        fp1_short_wake;
  logic        fp1_long_wake;
  logic        load_wake;

  // the same events before kills and cancels, which pick the register number
  logic        mul_pick;
  logic        i2f_pick;
  logic        fp1_short_pick;
  logic        fp1_long_pick;

  always_comb begin
    uop_t fp1_rf1;
    uop_t fp1_rf2;
    fu_e  md_fu;
    fp1_rf1 = rf1_op[LANE_FP1].uop;
    fp1_rf2 = rf2_q[LANE_FP1].uop;
    md_fu   = rf2_q[LANE_MULDIV].uop.f.fu;
    // a csr runs at the head, so none of its operands comes from a load in
    // its shadow, and its wake waits only for the read ports
    csr_wake = rf1_op[LANE_ALUBR].valid && rf1_op[LANE_ALUBR].uop.f.fu == FU_CSR &&
        !rf1_op[LANE_ALUBR].dead && granted[LANE_ALUBR] && !kill_rf1[LANE_ALUBR];
    mul_wake = rf2_q[LANE_MULDIV].valid && !kill_rf2[LANE_MULDIV] && md_fu == FU_MUL;
    i2f_wake = rf2_q[LANE_MULDIV].valid && !kill_rf2[LANE_MULDIV] && md_fu == FU_I2F;
    fp1_short_wake = rf1_op[LANE_FP1].valid && !squash_rf1[LANE_FP1] && !kill_rf1[LANE_FP1] &&
        fp1_rf1.f.fu != FU_FDIV && fp1_short(fp1_rf1);
    fp1_long_wake = rf2_q[LANE_FP1].valid && !kill_rf2[LANE_FP1] && fp1_rf2.f.fu != FU_FDIV &&
        !fp1_short(fp1_rf2);
    load_wake = ex_valid_q[LANE_LD];

    mul_pick = rf2_q[LANE_MULDIV].valid && md_fu == FU_MUL;
    i2f_pick = rf2_q[LANE_MULDIV].valid && md_fu == FU_I2F;
    fp1_short_pick = rf1_op[LANE_FP1].valid && fp1_rf1.f.fu != FU_FDIV && fp1_short(fp1_rf1);
    fp1_long_pick = rf2_q[LANE_FP1].valid && fp1_rf2.f.fu != FU_FDIV && !fp1_short(fp1_rf2);
  end

  always_comb begin
    uop_t csr_op;
    uop_t fp1_rf1;
    uop_t fp1_rf2;
    uop_t md_rf2;
    uop_t ld_ex;
    csr_op  = rf1_op[LANE_ALUBR].uop;
    fp1_rf1 = rf1_op[LANE_FP1].uop;
    fp1_rf2 = rf2_q[LANE_FP1].uop;
    md_rf2  = rf2_q[LANE_MULDIV].uop;
    ld_ex   = ex_uop_q[LANE_LD];

    for (int l = 0; l < 3; l++) begin
      int_wake[WAKE_ALU0+l].valid = sel_wake[l];
      int_wake[WAKE_ALU0+l].pdst  = sel_pdst[l];
      int_wake[WAKE_ALU0+l].port  = PORT_W'(l);
    end
    int_wake[WAKE_CSR].valid = csr_wake && int_dest(csr_op);
    int_wake[WAKE_CSR].pdst = csr_op.pdst;
    int_wake[WAKE_CSR].port = PORT_W'(IWB_ALUBR);

    // Results on the shared ports hold write slots booked at select, which keep
    // them one a cycle even before kills, so the kills gate only the valid bit.
    int_wake[WAKE_SHARED].valid = (mul_wake && int_dest(md_rf2)) ||
        (fp1_short_wake && int_dest(fp1_rf1)) || (fp1_long_wake && int_dest(fp1_rf2));
    int_wake[WAKE_SHARED].pdst = '0;
    int_wake[WAKE_SHARED].port = PORT_W'(IWB_SHARED);
    if (mul_pick && int_dest(md_rf2)) int_wake[WAKE_SHARED].pdst = md_rf2.pdst;
    if (fp1_short_pick && int_dest(fp1_rf1)) int_wake[WAKE_SHARED].pdst = fp1_rf1.pdst;
    if (fp1_long_pick && int_dest(fp1_rf2)) int_wake[WAKE_SHARED].pdst = fp1_rf2.pdst;
    if (int_div_wake_q[1]) begin
      int_wake[WAKE_SHARED].valid = 1'b1;
      int_wake[WAKE_SHARED].pdst  = int_div_pdst_q[1];
    end
    if (fp_div_wake_q[1] && fp_div_to_int_q[1]) begin
      int_wake[WAKE_SHARED].valid = 1'b1;
      int_wake[WAKE_SHARED].pdst  = fp_div_pdst_q[1];
    end

    int_wake[WAKE_LD].valid = load_wake && int_dest(ld_ex);
    int_wake[WAKE_LD].pdst  = ld_ex.pdst;
    int_wake[WAKE_LD].port  = PORT_W'(IWB_LD);
    if (replay_q && !replay_fp_q) begin
      int_wake[WAKE_LD].valid = 1'b1;
      int_wake[WAKE_LD].pdst  = replay_pdst_q;
    end

    fp_wake[FWB_FP0].valid = fp0_late_valid_q && fp_dest(fp0_late_uop_q);
    fp_wake[FWB_FP0].pdst = fp0_late_uop_q.pdst;
    fp_wake[FWB_FP0].port = PORT_W'(FWB_FP0);

    fp_wake[FWB_FP1].valid = (fp1_short_wake && fp_dest(fp1_rf1)) ||
        (fp1_long_wake && fp_dest(fp1_rf2)) || (i2f_wake && fp_dest(md_rf2));
    fp_wake[FWB_FP1].pdst = '0;
    fp_wake[FWB_FP1].port = PORT_W'(FWB_FP1);
    if (fp1_short_pick && fp_dest(fp1_rf1)) fp_wake[FWB_FP1].pdst = fp1_rf1.pdst;
    if (fp1_long_pick && fp_dest(fp1_rf2)) fp_wake[FWB_FP1].pdst = fp1_rf2.pdst;
    if (i2f_pick && fp_dest(md_rf2)) fp_wake[FWB_FP1].pdst = md_rf2.pdst;
    if (fp_div_wake_q[1] && !fp_div_to_int_q[1]) begin
      fp_wake[FWB_FP1].valid = 1'b1;
      fp_wake[FWB_FP1].pdst  = fp_div_pdst_q[1];
    end

    fp_wake[FWB_LD].valid = load_wake && fp_dest(ld_ex);
    fp_wake[FWB_LD].pdst  = ld_ex.pdst;
    fp_wake[FWB_LD].port  = PORT_W'(FWB_LD);
    if (replay_q && replay_fp_q) begin
      fp_wake[FWB_LD].valid = 1'b1;
      fp_wake[FWB_LD].pdst  = replay_pdst_q;
    end
  end

  // A csr in RF1 keeps alu-br from selecting, so its wake never meets alu-br's own and can
  // take the same queue slot. The slot is an OR of the two, which keeps a select off the late
  // register number. Both use port IWB_ALUBR.
  always_comb begin
    queue_int_wake[WAKE_ALU0] = int_wake[WAKE_ALU0];
    queue_int_wake[WAKE_ALU0+1] = int_wake[WAKE_ALU0+1];
    queue_int_wake[WAKE_ALU0+2] = int_wake[WAKE_CSR].valid ? int_wake[WAKE_CSR] :
        int_wake[WAKE_ALU0+2];
    queue_int_wake[QUEUE_WAKE_SHARED] = int_wake[WAKE_SHARED];
    queue_int_wake[QUEUE_WAKE_LD] = int_wake[WAKE_LD];
  end

  // broadcast for rename and dispatch; single-cycle micro-ops are announced
  // from RF2, once they hold their read ports and have left the load shadow
  always_comb begin
    for (int l = 0; l < 3; l++) begin
      ready.int_wake_valid[l] = rf2_q[l].valid && !kill_rf2[l] && int_dest(rf2_q[l].uop) &&
          rf2_q[l].uop.f.fu != FU_CSR;
      ready.int_wake_pdst[l] = rf2_q[l].uop.pdst;
    end
    for (int w = WAKE_CSR; w < INT_WAKES; w++) begin
      ready.int_wake_valid[w] = int_wake[w].valid;
      ready.int_wake_pdst[w]  = int_wake[w].pdst;
    end
    for (int w = 0; w < FP_WAKES; w++) begin
      ready.fp_wake_valid[w] = fp_wake[w].valid;
      ready.fp_wake_pdst[w]  = fp_wake[w].pdst;
    end
    ready.cancel_valid[0] = wakeup.load_cancel;
    ready.cancel_fp[0] = wakeup.load_cancel_fp;
    ready.cancel_pdst[0] = wakeup.load_cancel_pdst;
    for (int c = 1; c < INT_CANCELS; c++) begin
      ready.cancel_valid[c] = int_cancel[c].valid;
      ready.cancel_fp[c] = 1'b0;
      ready.cancel_pdst[c] = int_cancel[c].pdst;
    end
    ready.cancel_valid[4] = squash_rf1[LANE_MULDIV] && rf1_op[LANE_MULDIV].uop.pdst_valid;
    ready.cancel_fp[4] = rf1_op[LANE_MULDIV].uop.pdst_fp;
    ready.cancel_pdst[4] = rf1_op[LANE_MULDIV].uop.pdst;
  end

  // control registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ex_valid_q       <= '0;
      int_div_wake_q   <= '0;
      fp_div_wake_q    <= '0;
      fp0_late_valid_q <= 1'b0;
      replay_q         <= 1'b0;
      csr_bubble_q     <= 1'b0;
      int_wake_last    <= '0;
      fp_wake_last     <= '0;
    end else begin
      ex_valid_q <= ex_valid_d;
      int_div_wake_q <= {int_div_wake_q[0], int_div_grant} & {2{!flush.valid}};
      fp_div_wake_q <= {fp_div_wake_q[0], fp_div_grant} & {2{!flush.valid}};
      fp0_late_valid_q <= ex_valid_q[LANE_FP0] && !dies(
          ex_uop_q[LANE_FP0].brmask, kill_mask, flush.valid
      );
      replay_q <= wakeup.replay_announce && wakeup.replay_pdst_valid && !flush.valid;
      csr_bubble_q <= sel_valid[LANE_ALUBR] && sel_uop[LANE_ALUBR].f.fu == FU_CSR;
      int_wake_last <= flush.valid ? '0 : queue_int_wake;
      fp_wake_last <= flush.valid ? '0 : fp_wake;
    end
  end

  // stage registers; only their valid bits are reset
  always_ff @(posedge clk) begin
    rf1_q <= rf1_d;
    rf2_q <= rf2_d;
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        rf1_q[l].valid <= 1'b0;
        rf2_q[l].valid <= 1'b0;
      end
    end
  end

  // data registers
  always_ff @(posedge clk) begin
    rf2_read_port_q <= read_port;
    port_addr_q     <= port_addr;
    ex_uop_q        <= ex_uop_d;
    ex_src_q        <= ex_src_d;
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < SRCS; s++) begin
        ex_bypass_q[l][s] <= rf2_q[l].kind[s] == SRC_EX;
        ex_port_q[l][s]   <= rf2_q[l].port[s];
      end
    end
    int_div_pdst_q        <= {int_div_pdst_q[0], wakeup.int_div_pdst};
    fp_div_pdst_q         <= {fp_div_pdst_q[0], wakeup.fp_div_pdst};
    fp_div_to_int_q       <= {fp_div_to_int_q[0], wakeup.fp_div_to_int};
    fp0_late_uop_q        <= ex_uop_q[LANE_FP0];
    fp0_late_uop_q.brmask <= clear_tag(ex_uop_q[LANE_FP0].brmask, branch.valid, branch.tag);
    replay_pdst_q         <= wakeup.replay_pdst;
    replay_fp_q           <= wakeup.replay_fp;
  end

  // pipes
  `define DGF_ISSUE_EXEC(IF, LANE, VALID) \
    assign IF.valid = VALID; \
    assign IF.uop = ex_uop_q[LANE]; \
    assign IF.src1 = ex_src_q[LANE][0]; \
    assign IF.src2 = ex_src_q[LANE][1]; \
    assign IF.src3 = ex_src_q[LANE][2]; \
    assign IF.src1_bypass = ex_bypass_q[LANE][0]; \
    assign IF.src2_bypass = ex_bypass_q[LANE][1]; \
    assign IF.src3_bypass = ex_bypass_q[LANE][2]; \
    assign IF.src1_port = ex_port_q[LANE][0]; \
    assign IF.src2_port = ex_port_q[LANE][1]; \
    assign IF.src3_port = ex_port_q[LANE][2];

  `DGF_ISSUE_EXEC(exec_alu0, LANE_ALU0, ex_valid_q[LANE_ALU0])
  `DGF_ISSUE_EXEC(exec_alu1, LANE_ALU1, ex_valid_q[LANE_ALU1])
  `DGF_ISSUE_EXEC(exec_alubr, LANE_ALUBR, ex_valid_q[LANE_ALUBR])
  `DGF_ISSUE_EXEC(exec_muldiv, LANE_MULDIV,
                  ex_valid_q[LANE_MULDIV] && ex_uop_q[LANE_MULDIV].f.fu != FU_I2F)
  `DGF_ISSUE_EXEC(exec_i2f, LANE_MULDIV,
                  ex_valid_q[LANE_MULDIV] && ex_uop_q[LANE_MULDIV].f.fu == FU_I2F)
  `DGF_ISSUE_EXEC(exec_ld, LANE_LD, ex_valid_q[LANE_LD])
  `DGF_ISSUE_EXEC(exec_sta, LANE_STA, ex_valid_q[LANE_STA])
  `DGF_ISSUE_EXEC(exec_std, LANE_STD, ex_valid_q[LANE_STD])
  `DGF_ISSUE_EXEC(exec_fp0, LANE_FP0, ex_valid_q[LANE_FP0])
  `DGF_ISSUE_EXEC(exec_fp1, LANE_FP1, ex_valid_q[LANE_FP1])

  `undef DGF_ISSUE_EXEC

endmodule
