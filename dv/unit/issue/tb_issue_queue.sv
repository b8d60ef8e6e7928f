module tb_issue_queue;
  import dgf_pkg::*;
  import dgf_issue_pkg::*;

  localparam int Depth = 8;
  localparam brtag_t Tag = 4'd3;
  localparam preg_t SurvivorSource = 8'd21;
  localparam preg_t KilledSource = 8'd22;
  localparam preg_t OldSource = 8'd23;

  logic                                      clk;
  logic                                      rst_n;
  int                                        errors;
  int                                        checks;
  int                                        cycle;

  logic    [   QUEUE_WRITES-1:0]             write_valid;
  uop_t    [   QUEUE_WRITES-1:0]             write_uop;
  logic    [                3:0]             used;
  logic    [                3:0]             free;
  wake_t   [QUEUE_INT_WAKES-1:0]             int_wake;
  wake_t   [       FP_WAKES-1:0]             fp_wake;
  cancel_t [    INT_CANCELS-1:0]             int_cancel;
  cancel_t                                   fp_cancel;
  logic                                      select_valid;
  logic    [  QUEUE_INDEX_W-1:0]             select_index;
  uop_t                                      select_uop;
  logic    [           SRCS-1:0][       1:0] select_age;
  logic    [           SRCS-1:0][PORT_W-1:0] select_port;
  uop_t                                      payload_uop;
  logic                                      want_int_long;
  logic                                      want_fp_long;

  dgf_branch_if branch ();
  dgf_flush_if flush ();

  dgf_issue_queue #(
      .PIPE   (PIPE_ALU0),
      .DEPTH  (Depth),
      .SELECTS(1)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .write_valid  (write_valid),
      .write_uop    (write_uop),
      .used         (used),
      .free         (free),
      .int_wake     (int_wake),
      .fp_wake      (fp_wake),
      .int_wake_last('0),
      .fp_wake_last ('0),
      .int_cancel   (int_cancel),
      .fp_cancel    (fp_cancel),
      .load_cancel  (int_cancel[0]),
      .select_block (1'b0),
      .head_valid   (1'b0),
      .head         ('0),
      .divide_ok    (1'b1),
      .int_short_ok (1'b1),
      .int_long_ok  (1'b1),
      .fp_short_ok  (1'b1),
      .fp_long_ok   (1'b1),
      .want_int_long(want_int_long),
      .want_fp_long (want_fp_long),
      .select_valid (select_valid),
      .select_index (select_index),
      .select_uop   (select_uop),
      .select_age   (select_age),
      .select_port  (select_port),
      .select_cancel(),
      .select_kill  (),
      .select_reads (),
      .select_wake  (),
      .select_pdst  (),
      .check_index  ('0),
      .check_load_cancel(),
      .check_uop    (),
      .payload_index('0),
      .payload_uop  (payload_uop),
      .rearm_valid  (1'b0),
      .rearm_index  ('0),
      .retry_valid  (1'b0),
      .retry_index  ('0),
      .release_valid(1'b0),
      .release_hold (1'b0),
      .release_index('0),
      .branch       (branch.sink),
      .flush        (flush.sink)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(logic condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, message);
    end
  endtask

  // an add waiting on one integer source
  function automatic uop_t waiting_add(preg_t source, int rob_index, brmask_t brmask);
    uop_t u;
    u = '0;
    u.f.fu = FU_ALU;
    u.pipe = PIPE_ALU0;
    u.psrc1 = source;
    u.psrc1_valid = 1'b1;
    u.psrc1_ready = 1'b0;
    u.pdst = preg_t'(40 + rob_index);
    u.pdst_valid = 1'b1;
    u.rob.idx = ROB_IDX_W'(rob_index);
    u.brmask = brmask;
    return u;
  endfunction

  task automatic idle_inputs();
    write_valid = '0;
    write_uop = '0;
    int_wake = '0;
    fp_wake = '0;
    int_cancel = '0;
    fp_cancel = '0;
    branch.valid = 1'b0;
    branch.mispredict = 1'b0;
    branch.tag = '0;
    flush.valid = 1'b0;
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  brmask_t under_branch;
  int      survivor_selects;
  int      killed_selects;

  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    under_branch = brmask_t'(1) << Tag;
    branch.redirect_pc = '0;
    branch.rob = '0;
    branch.lq = '0;
    branch.sq = '0;
    branch.record_valid = 1'b0;
    branch.record = '0;
    branch.taken = 1'b0;
    branch.target = '0;
    flush.pc = '0;
    flush.replay = 1'b0;
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // leave the first two slots with opposite stale masks: slot 0 under the branch, slot 1 not
    write_valid = 2'b11;
    write_uop[0] = waiting_add(OldSource, 1, under_branch);
    write_uop[1] = waiting_add(OldSource, 2, '0);
    step();
    check(used == 4'd2, $sformatf("two entries expected after the first writes, used %0d", used));
    flush.valid = 1'b1;
    step();
    check(used == 4'd0, $sformatf("the flush left %0d entries", used));

    // in the mispredict cycle, write 0 lands in slot 0 and is not under the branch, while
    // write 1 lands in slot 1 and is
    branch.valid = 1'b1;
    branch.mispredict = 1'b1;
    branch.tag = Tag;
    write_valid = 2'b11;
    write_uop[0] = waiting_add(SurvivorSource, 3, '0);
    write_uop[1] = waiting_add(KilledSource, 4, under_branch);
    step();
    check(used == 4'd1, $sformatf("one entry should survive the mispredict, used %0d", used));
    check(free == 4'(Depth - 1), $sformatf("free %0d after the mispredict", free));

    // wake both sources; only the micro-op outside the branch may issue
    int_wake[0] = '{valid: 1'b1, pdst: SurvivorSource, port: '0};
    int_wake[1] = '{valid: 1'b1, pdst: KilledSource, port: PORT_W'(1)};
    survivor_selects = 0;
    killed_selects = 0;
    for (int n = 0; n < 6; n++) begin
      #1;
      if (select_valid && select_uop.rob.idx == ROB_IDX_W'(3)) survivor_selects++;
      if (select_valid && select_uop.rob.idx == ROB_IDX_W'(4)) killed_selects++;
      step();
    end
    check(survivor_selects == 1, $sformatf(
          "the surviving micro-op was selected %0d times", survivor_selects));
    check(killed_selects == 0, $sformatf(
          "the killed micro-op was selected %0d times", killed_selects));

    $display("tb_issue_queue: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("PASS tb_issue_queue");
    else $display("FAIL tb_issue_queue");
    $finish;
  end

endmodule
