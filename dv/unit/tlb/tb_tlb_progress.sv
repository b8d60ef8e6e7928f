module tb_tlb_progress;
  import dgf_pkg::*;

  localparam int unsigned Ports = 2;
  localparam int unsigned Entries = 32;
  localparam int unsigned Misses = 2;
  // enough fills that an unprotected entry is almost surely replaced
  localparam int unsigned Crowd = 120;
  localparam logic [VPN_W-1:0] Base = 36'h0_0004_0000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  logic [Ports-1:0] lookup_valid;
  logic [Ports-1:0][VPN_W-1:0] lookup_vpn;
  access_e [Ports-1:0] lookup_access;
  logic [Ports-1:0] lookup_oldest;
  logic [Ports-1:0] fault_taken;
  logic [Ports-1:0] hit;
  logic [Ports-1:0][PPN_W-1:0] ppn;
  logic [Ports-1:0] page_fault;
  logic [Ports-1:0] access_fault;
  logic miss_launch;

  dgf_tlb_if mmu ();

  /* verilator lint_off PINCONNECTEMPTY */
  dgf_tlb #(
      .ENTRIES(Entries),
      .PORTS  (Ports),
      .MISSES (Misses)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .priv         (PRIV_S),
      .sum          (1'b0),
      .mxr          (1'b0),
      .satp_mode    (4'd8),
      .lookup_valid (lookup_valid),
      .lookup_vpn   (lookup_vpn),
      .lookup_access(lookup_access),
      .lookup_dirty ('0),
      .lookup_reread('0),
      .lookup_oldest(lookup_oldest),
      .hit          (hit),
      .ppn          (ppn),
      .page_fault   (page_fault),
      .access_fault (access_fault),
      .dirty_needed (),
      .io           (),
      .clear_fault  (1'b0),
      .fault_taken  (fault_taken),
      .miss_launch  (miss_launch),
      .miss_busy    (),
      .mmu          (mmu.tlb)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic fail(string what);
    errors++;
    $error("%0t: %s", $time, what);
  endtask

  function automatic logic [PPN_W-1:0] frame(logic [VPN_W-1:0] vpn);
    return PPN_W'(vpn) ^ PPN_W'(28'h0_0123);
  endfunction

  // walker stand-in: takes every request and remembers the page of each id
  logic [Misses-1:0] taken;
  logic [Misses-1:0][VPN_W-1:0] taken_vpn;

  always_ff @(posedge clk) begin
    if (!rst_n || mmu.flush_all) begin
      taken <= '0;
    end else begin
      if (mmu.req_valid && mmu.req_ready) begin
        taken[mmu.req_id]     <= 1'b1;
        taken_vpn[mmu.req_id] <= mmu.req_vpn;
      end
      if (mmu.resp_valid) begin
        taken[mmu.resp_id] <= 1'b0;
      end
    end
  end

  task automatic idle();
    lookup_valid  = '0;
    lookup_oldest = '0;
    fault_taken   = '0;
  endtask

  task automatic look(int port, logic [VPN_W-1:0] vpn, logic oldest);
    lookup_valid[port]  = 1'b1;
    lookup_vpn[port]    = vpn;
    lookup_access[port] = ACCESS_LOAD;
    lookup_oldest[port] = oldest;
  endtask

  // waits until the request for this page has been taken
  task automatic wait_taken(logic [VPN_W-1:0] vpn, output int id);
    id = -1;
    for (int cycle = 0; cycle < 20 && id < 0; cycle++) begin
      @(negedge clk);
      for (int m = 0; m < Misses; m++) begin
        if (taken[m] && taken_vpn[m] == vpn) id = m;
      end
    end
    if (id < 0) fail($sformatf("no request taken for %h", vpn));
  endtask

  // one-cycle answer: 0 fills, 1 page fault, 2 access fault
  task automatic answer(int id, logic [VPN_W-1:0] vpn, int kind);
    tlb_entry_t entry;
    entry = '0;
    entry.ppn = frame(vpn);
    {entry.r, entry.w, entry.a, entry.d, entry.pmp_r, entry.pmp_w} = '1;
    mmu.resp_valid = 1'b1;
    mmu.resp_id = 1'(id);
    mmu.resp_vpn = vpn;
    mmu.resp_access = ACCESS_LOAD;
    mmu.resp_entry = entry;
    mmu.resp_page_fault = (kind == 1);
    mmu.resp_access_fault = (kind == 2);
    @(negedge clk);
    mmu.resp_valid = 1'b0;
  endtask

  // a miss on one port, walked and answered
  task automatic walk(int port, logic [VPN_W-1:0] vpn, logic oldest, int kind);
    int id;
    idle();
    look(port, vpn, oldest);
    #1;
    if (hit[port] || !miss_launch) fail($sformatf("%h: no miss launched", vpn));
    @(negedge clk);
    idle();
    wait_taken(vpn, id);
    if (id >= 0) answer(id, vpn, kind);
  endtask

  // expected result of one lookup, checked before the edge
  task automatic expect_result(int port, logic [VPN_W-1:0] vpn, logic oldest, int kind,
                               logic take = 1'b0);
    idle();
    look(port, vpn, oldest);
    fault_taken[port] = take;
    #1;
    checks++;
    if (kind < 0) begin
      if (hit[port]) fail($sformatf("port %0d %h: hit, expected a miss", port, vpn));
    end else if (!hit[port]) begin
      fail($sformatf("port %0d %h: miss, expected a hit", port, vpn));
    end else if (page_fault[port] !== (kind == 1) || access_fault[port] !== (kind == 2)) begin
      fail($sformatf(
           "port %0d %h: faults %b%b, expected kind %0d",
           port,
           vpn,
           page_fault[port],
           access_fault[port],
           kind
           ));
    end else if (kind == 0 && ppn[port] !== frame(vpn)) begin
      fail($sformatf("port %0d %h: ppn %h, expected %h", port, vpn, ppn[port], frame(vpn)));
    end else if (miss_launch) begin
      fail($sformatf("port %0d %h: a hit launched a miss", port, vpn));
    end
    @(negedge clk);
    idle();
  endtask

  task automatic flush();
    mmu.flush_all = 1'b1;
    @(negedge clk);
    mmu.flush_all = 1'b0;
  endtask

  initial begin
    int first_id;
    int second_id;
    logic [VPN_W-1:0] page_a;
    logic [VPN_W-1:0] page_b;
    logic [VPN_W-1:0] page_c;

    rst_n = 1'b0;
    idle();
    lookup_vpn = '0;
    lookup_access = {Ports{ACCESS_LOAD}};
    mmu.req_ready = 1'b1;
    mmu.resp_valid = 1'b0;
    mmu.resp_id = 1'b0;
    mmu.resp_vpn = '0;
    mmu.resp_access = ACCESS_LOAD;
    mmu.resp_entry = '0;
    mmu.resp_page_fault = 1'b0;
    mmu.resp_access_fault = 1'b0;
    mmu.flush_all = 1'b0;
    mmu.flush_vpn_valid = 1'b0;
    mmu.flush_vpn = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // two misses out at once, both fault: each keeps its own record
    page_a = Base + 1;
    page_b = Base + 2;
    look(0, page_a, 1'b0);
    look(1, page_b, 1'b0);
    @(negedge clk);
    @(negedge clk);
    idle();
    wait_taken(page_a, first_id);
    wait_taken(page_b, second_id);
    if (first_id >= 0 && second_id >= 0) begin
      answer(first_id, page_a, 1);
      answer(second_id, page_b, 2);
    end
    expect_result(0, page_a, 1'b0, 1);
    expect_result(1, page_b, 1'b0, 2);
    expect_result(1, page_a, 1'b0, 1);
    expect_result(0, page_b, 1'b0, 2);

    // taking one fault drops that record only
    expect_result(0, page_a, 1'b0, 1, 1'b1);
    expect_result(1, page_b, 1'b0, 2);
    expect_result(0, page_a, 1'b0, -1);
    flush();
    repeat (4) @(negedge clk);

    // the oldest access's page survives a crowd of fills that are never used
    page_c = Base + 3;
    walk(0, page_c, 1'b1, 0);
    for (int i = 0; i < Crowd; i++) begin
      walk(1, Base + 36'h100 + VPN_W'(i), 1'b0, 0);
    end
    expect_result(0, page_c, 1'b1, 0);

    // the oldest access's fault record is dropped only by the oldest access
    flush();
    repeat (4) @(negedge clk);
    walk(0, page_a, 1'b1, 1);
    expect_result(1, page_a, 1'b0, 1, 1'b1);
    walk(1, page_b, 1'b0, 2);
    walk(1, Base + 4, 1'b0, 1);
    expect_result(0, page_a, 1'b1, 1);
    expect_result(0, page_a, 1'b1, 1, 1'b1);
    expect_result(0, page_a, 1'b1, -1);

    $display("tb_tlb_progress: %0d checks", checks);
    if (checks < 12) fail("too few checks");
    if (errors == 0) $display("PASS tb_tlb_progress");
    else $fatal(1, "FAIL tb_tlb_progress: %0d errors", errors);
    $finish;
  end

endmodule
