/* verilator coverage_off */
// clocked processes update shared state in order, as testbench code does
/* verilator lint_off BLKSEQ */
module tb;
  import dgf_tb_pkg::*;

  logic                            clk;
  logic                            rst_n;

  logic            [  IdWidth-1:0] axi_awid;
  logic            [AddrWidth-1:0] axi_awaddr;
  logic            [          7:0] axi_awlen;
  logic            [          2:0] axi_awsize;
  logic            [          1:0] axi_awburst;
  logic                            axi_awlock;
  logic            [          3:0] axi_awcache;
  logic            [          2:0] axi_awprot;
  logic                            axi_awvalid;
  logic                            axi_awready;
  logic            [DataWidth-1:0] axi_wdata;
  logic            [StrbWidth-1:0] axi_wstrb;
  logic                            axi_wlast;
  logic                            axi_wvalid;
  logic                            axi_wready;
  logic            [  IdWidth-1:0] axi_bid;
  logic            [          1:0] axi_bresp;
  logic                            axi_bvalid;
  logic                            axi_bready;
  logic            [  IdWidth-1:0] axi_arid;
  logic            [AddrWidth-1:0] axi_araddr;
  logic            [          7:0] axi_arlen;
  logic            [          2:0] axi_arsize;
  logic            [          1:0] axi_arburst;
  logic                            axi_arlock;
  logic            [          3:0] axi_arcache;
  logic            [          2:0] axi_arprot;
  logic                            axi_arvalid;
  logic                            axi_arready;
  logic            [  IdWidth-1:0] axi_rid;
  logic            [DataWidth-1:0] axi_rdata;
  logic            [          1:0] axi_rresp;
  logic                            axi_rlast;
  logic                            axi_rvalid;
  logic                            axi_rready;

  logic                            msip;
  logic                            mtip;
  logic                            meip;
  logic                            seip;
  logic            [         63:0] mtime_bus;
  logic            [         39:0] reset_vector;
  logic            [         63:0] hart_id;

  logic                            memory_busy;
  logic                            memory_b_held;
  longint unsigned                 instret;
  longint unsigned                 last_retire;

  // declared values stand for a run that starts every variable at random
  /* verilator lint_off PROCASSINIT */
  string                           elf_path;
  string                           hex_path;
  longint unsigned                 max_cycles = 2_000_000;
  longint unsigned                 stall_limit = 20_000;
  int unsigned                     reset_cycles = 16;
  longint unsigned                 reset_mid = 0;
  int unsigned                     reset_mid_length = 8;
  bit                              reset_mid_writes = 1'b0;
  localparam longint unsigned ResetMidPatience = 20000;
  bit                              reset_mid_done = 1'b0;
  longint unsigned                 run_start = 0;
  bit                              finishing = 1'b0;

  // the core's default memory map is the one of this testbench and the model
  dgf_core dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .axi_awid    (axi_awid),
      .axi_awaddr  (axi_awaddr),
      .axi_awlen   (axi_awlen),
      .axi_awsize  (axi_awsize),
      .axi_awburst (axi_awburst),
      .axi_awlock  (axi_awlock),
      .axi_awcache (axi_awcache),
      .axi_awprot  (axi_awprot),
      .axi_awvalid (axi_awvalid),
      .axi_awready (axi_awready),
      .axi_wdata   (axi_wdata),
      .axi_wstrb   (axi_wstrb),
      .axi_wlast   (axi_wlast),
      .axi_wvalid  (axi_wvalid),
      .axi_wready  (axi_wready),
      .axi_bid     (axi_bid),
      .axi_bresp   (axi_bresp),
      .axi_bvalid  (axi_bvalid),
      .axi_bready  (axi_bready),
      .axi_arid    (axi_arid),
      .axi_araddr  (axi_araddr),
      .axi_arlen   (axi_arlen),
      .axi_arsize  (axi_arsize),
      .axi_arburst (axi_arburst),
      .axi_arlock  (axi_arlock),
      .axi_arcache (axi_arcache),
      .axi_arprot  (axi_arprot),
      .axi_arvalid (axi_arvalid),
      .axi_arready (axi_arready),
      .axi_rid     (axi_rid),
      .axi_rdata   (axi_rdata),
      .axi_rresp   (axi_rresp),
      .axi_rlast   (axi_rlast),
      .axi_rvalid  (axi_rvalid),
      .axi_rready  (axi_rready),
      .msip        (msip),
      .mtip        (mtip),
      .meip        (meip),
      .seip        (seip),
      .mtime       (mtime_bus),
      .reset_vector(reset_vector),
      .hart_id     (hart_id)
  );

  dgf_tb_axi_mem memory (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock (axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock (axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .b_held     (memory_b_held),
      .busy       (memory_busy)
  );

  dgf_tb_axi_checker protocol (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock (axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock (axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .b_held     (memory_b_held)
  );

  dgf_tb_irq interrupts (
      .clk      (clk),
      .rst_n    (rst_n),
      .msip     (msip),
      .mtip     (mtip),
      .meip     (meip),
      .seip     (seip),
      .mtime_out(mtime_bus)
  );

  dgf_tb_commit_monitor commits (
      .clk        (clk),
      .rst_n      (rst_n),
      .retire     (dut.u_retire_probe.retire),
      .reset_pc   (64'(reset_vector)),
      .meip       (meip),
      .seip       (seip),
      .msip       (msip),
      .mtip       (mtip),
      .instret    (instret),
      .last_retire(last_retire)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // memory, devices and model back to the program's start
  function automatic void prepare();
    int status;
    dgf_tb_mem_clear();
    if (hex_path.len() != 0) status = dgf_tb_mem_load_hex(hex_path);
    else status = dgf_tb_mem_load_elf(elf_path);
    if (status != 0) fail($sformatf("cannot load %s", hex_path.len() != 0 ? hex_path : elf_path));
    if (dgf_ref_config(64'(MainBase), 64'(MainSize), 64'(Main1Base), 64'(Main1Size)) != 0) begin
      fail("reference model refuses the memory map");
    end
    if (dgf_ref_init(elf_path, 64'(reset_vector), hart_id) != 0) begin
      fail($sformatf("reference model cannot load %s", elf_path));
    end
    io_reset();
  endfunction

  function automatic longint unsigned elapsed();
    return cycle >= run_start ? cycle - run_start : 0;
  endfunction

  function automatic void report(string verdict);
    real cycles;
    console_flush();
    cycles = real'(elapsed());
    if (cycles < 1.0) cycles = 1.0;
    $display("bandwidth bytes=%0d average=%0.2f peak=%0.2f bytes/cycle over %0d-cycle windows",
             bytes_moved, real'(bytes_moved) / cycles, real'(bytes_peak) / real'(bandwidth_window),
             bandwidth_window);
    $display("tb: at most %0d reads and %0d writes outstanding on the bus", reads_open_peak,
             writes_open_peak);
    $display("%s %s cycles=%0d instret=%0d%s", verdict, program_name, elapsed(), instret,
             verdict == "PASS" ? "" : {" ", fail_reason});
  endfunction

  initial begin
    string log_path;
    logic [39:0] value;
    rst_n = 1'b0;
    reset_vector = MainBase;
    hart_id = '0;
    if ($value$plusargs("reset_vector=%h", value)) reset_vector = value;
    void'($value$plusargs("hart_id=%h", hart_id));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("stall_cycles=%d", stall_limit));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("reset_mid=%d", reset_mid));
    void'($value$plusargs("reset_mid_cycles=%d", reset_mid_length));
    if ($value$plusargs("reset_mid_writes=%d", value)) reset_mid_writes = value != 0;
    void'($value$plusargs("bandwidth_window=%d", bandwidth_window));
    if (bandwidth_window == 0) bandwidth_window = 1;
    if (!$value$plusargs("elf=%s", elf_path)) elf_path = "";
    if (!$value$plusargs("hex=%s", hex_path)) hex_path = "";
    if ($value$plusargs("io_log=%s", log_path)) begin
      io_log_fd = $fopen(log_path, "w");
      if (io_log_fd == 0) fail($sformatf("cannot write %s", log_path));
    end
    program_name = base_name(elf_path.len() != 0 ? elf_path : hex_path);
    if (elf_path.len() == 0) begin
      fail("no program: +elf= is required, the reference model loads it");
    end else begin
      prepare();
    end

    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    run_start = cycle + 1;

    // reset in mid traffic, then the program runs again from the start
    if (reset_mid != 0 && reset_mid_writes) begin
      while (elapsed() < reset_mid || ((reads_open == 0 || writes_open == 0) &&
                                       elapsed() < reset_mid + ResetMidPatience))
      @(posedge clk);
      $display("tb: reset at cycle %0d with %0d reads and %0d writes outstanding", cycle,
               reads_open, writes_open);
      if (reads_open == 0 || writes_open == 0) begin
        fail("no cycle with both reads and writes outstanding for the reset");
      end
    end else if (reset_mid != 0) begin
      while (elapsed() < reset_mid || (!memory_busy && elapsed() < reset_mid + 1000))
      @(posedge clk);
      $display("tb: reset at cycle %0d with the bus %s", cycle, memory_busy ? "busy" : "idle");
    end
    if (reset_mid != 0) begin
      rst_n <= 1'b0;
      repeat (reset_mid_length) @(posedge clk);
      prepare();
      reset_mid_done = 1'b1;
      rst_n <= 1'b1;
      run_start = cycle + 1;
    end
  end

  // end of test and watchdogs
  always @(posedge clk) begin
    longint unsigned model_value;
    cycle++;
    if (!finishing) begin
      if (!failed && tohost_seen && rst_n) begin
        finishing = 1'b1;
        if (tohost_value != 64'd1) begin
          fail($sformatf("tohost %0h (code %0d)", tohost_value, tohost_value >> 1));
        end else if (dgf_ref_tohost(model_value) == 0 || model_value != tohost_value) begin
          fail($sformatf("the reference model did not write tohost %0h", tohost_value));
        end else if (reset_mid != 0 && !reset_mid_done) begin
          fail($sformatf("the program ended before the reset at cycle %0d", reset_mid));
        end
      end else if (!failed && rst_n && cycle - last_retire > stall_limit) begin
        fail($sformatf("nothing retired for %0d cycles", stall_limit));
      end else if (!failed && cycle >= max_cycles) begin
        fail($sformatf("cycle limit %0d reached", max_cycles));
      end
      if (failed) begin
        finishing = 1'b1;
        report("FAIL");
        $error("%s failed: %s", program_name, fail_reason);
        $finish;
      end else if (finishing) begin
        report("PASS");
        $finish;
      end
    end
  end

  final begin
    if (io_log_fd != 0) $fclose(io_log_fd);
  end

endmodule
/* verilator lint_on BLKSEQ */
/* verilator coverage_on */
