/* verilator coverage_off */
// runs the core's netlist beside the rtl core of the testbench, on the same inputs, and fails the
// test when the netlist's outputs differ or its handshake outputs are unknown after reset
module dgf_gls_shadow
  import dgf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // inputs of both cores
    input logic                 axi_awready,
    input logic                 axi_wready,
    input logic [  IdWidth-1:0] axi_bid,
    input logic [          1:0] axi_bresp,
    input logic                 axi_bvalid,
    input logic                 axi_arready,
    input logic [  IdWidth-1:0] axi_rid,
    input logic [DataWidth-1:0] axi_rdata,
    input logic [          1:0] axi_rresp,
    input logic                 axi_rlast,
    input logic                 axi_rvalid,
    input logic                 msip,
    input logic                 mtip,
    input logic                 meip,
    input logic                 seip,
    input logic [         63:0] mtime_bus,
    input logic [AddrWidth-1:0] reset_vector,
    input logic [         63:0] hart_id,

    // outputs of the rtl core
    input logic [  IdWidth-1:0] axi_awid,
    input logic [AddrWidth-1:0] axi_awaddr,
    input logic [          7:0] axi_awlen,
    input logic [          2:0] axi_awsize,
    input logic [          1:0] axi_awburst,
    input logic                 axi_awlock,
    input logic [          3:0] axi_awcache,
    input logic [          2:0] axi_awprot,
    input logic                 axi_awvalid,
    input logic [DataWidth-1:0] axi_wdata,
    input logic [StrbWidth-1:0] axi_wstrb,
    input logic                 axi_wlast,
    input logic                 axi_wvalid,
    input logic                 axi_bready,
    input logic [  IdWidth-1:0] axi_arid,
    input logic [AddrWidth-1:0] axi_araddr,
    input logic [          7:0] axi_arlen,
    input logic [          2:0] axi_arsize,
    input logic [          1:0] axi_arburst,
    input logic                 axi_arlock,
    input logic [          3:0] axi_arcache,
    input logic [          2:0] axi_arprot,
    input logic                 axi_arvalid,
    input logic                 axi_rready
);

  typedef logic [DataWidth-1:0] word_t;

  logic            [  IdWidth-1:0] gate_awid;
  logic            [AddrWidth-1:0] gate_awaddr;
  logic            [          7:0] gate_awlen;
  logic            [          2:0] gate_awsize;
  logic            [          1:0] gate_awburst;
  logic                            gate_awlock;
  logic            [          3:0] gate_awcache;
  logic            [          2:0] gate_awprot;
  logic                            gate_awvalid;
  logic            [DataWidth-1:0] gate_wdata;
  logic            [StrbWidth-1:0] gate_wstrb;
  logic                            gate_wlast;
  logic                            gate_wvalid;
  logic                            gate_bready;
  logic            [  IdWidth-1:0] gate_arid;
  logic            [AddrWidth-1:0] gate_araddr;
  logic            [          7:0] gate_arlen;
  logic            [          2:0] gate_arsize;
  logic            [          1:0] gate_arburst;
  logic                            gate_arlock;
  logic            [          3:0] gate_arcache;
  logic            [          2:0] gate_arprot;
  logic                            gate_arvalid;
  logic                            gate_rready;

  longint unsigned                 cycles_compared = 0;
  longint unsigned                 reset_cycles_seen = 0;
  bit                              reset_checked = 1'b0;

  dgf_core_netlist netlist (
      .clk         (clk),
      .rst_n       (rst_n),
      .axi_awid    (gate_awid),
      .axi_awaddr  (gate_awaddr),
      .axi_awlen   (gate_awlen),
      .axi_awsize  (gate_awsize),
      .axi_awburst (gate_awburst),
      .axi_awlock  (gate_awlock),
      .axi_awcache (gate_awcache),
      .axi_awprot  (gate_awprot),
      .axi_awvalid (gate_awvalid),
      .axi_awready (axi_awready),
      .axi_wdata   (gate_wdata),
      .axi_wstrb   (gate_wstrb),
      .axi_wlast   (gate_wlast),
      .axi_wvalid  (gate_wvalid),
      .axi_wready  (axi_wready),
      .axi_bid     (axi_bid),
      .axi_bresp   (axi_bresp),
      .axi_bvalid  (axi_bvalid),
      .axi_bready  (gate_bready),
      .axi_arid    (gate_arid),
      .axi_araddr  (gate_araddr),
      .axi_arlen   (gate_arlen),
      .axi_arsize  (gate_arsize),
      .axi_arburst (gate_arburst),
      .axi_arlock  (gate_arlock),
      .axi_arcache (gate_arcache),
      .axi_arprot  (gate_arprot),
      .axi_arvalid (gate_arvalid),
      .axi_arready (axi_arready),
      .axi_rid     (axi_rid),
      .axi_rdata   (axi_rdata),
      .axi_rresp   (axi_rresp),
      .axi_rlast   (axi_rlast),
      .axi_rvalid  (axi_rvalid),
      .axi_rready  (gate_rready),
      .msip        (msip),
      .mtip        (mtip),
      .meip        (meip),
      .seip        (seip),
      .mtime       (mtime_bus),
      .reset_vector(reset_vector),
      .hart_id     (hart_id)
  );

  // a bit that the rtl core drives to 0 or 1 must be the same in the netlist
  function automatic bit differs(word_t rtl_value, word_t gate_value);
    for (int i = 0; i < DataWidth; i++) begin
      if (!$isunknown(rtl_value[i]) && gate_value[i] !== rtl_value[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void compare(string name, word_t rtl_value, word_t gate_value);
    if (differs(rtl_value, gate_value)) begin
      fail($sformatf(
           "netlist output %s is %0h where the rtl core drives %0h", name, gate_value, rtl_value));
    end
  endfunction

  function automatic void check_known(string name, logic gate_value);
    if ($isunknown(gate_value)) begin
      fail($sformatf("netlist output %s is unknown after reset", name));
    end
  endfunction

  // Outputs are sampled on the falling edge, because the cell models update their flip-flops in
  // the same step as the rising edge and a sample there could see either value.
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (!reset_checked) begin
        $display("gls: netlist left reset after %0d cycles", reset_cycles_seen);
        reset_checked = 1'b1;
        dgf_gls_pkg::running = 1'b1;
      end
      if (dgf_gls_pkg::late_unknown_controls != 0) begin
        fail($sformatf(
             "unknown controls at a macro after reset (%s)", dgf_gls_pkg::late_unknown_scope));
      end

      // handshakes, every cycle
      check_known("axi_awvalid", gate_awvalid);
      check_known("axi_wvalid", gate_wvalid);
      check_known("axi_bready", gate_bready);
      check_known("axi_arvalid", gate_arvalid);
      check_known("axi_rready", gate_rready);
      compare("axi_awvalid", word_t'(axi_awvalid), word_t'(gate_awvalid));
      compare("axi_wvalid", word_t'(axi_wvalid), word_t'(gate_wvalid));
      compare("axi_bready", word_t'(axi_bready), word_t'(gate_bready));
      compare("axi_arvalid", word_t'(axi_arvalid), word_t'(gate_arvalid));
      compare("axi_rready", word_t'(axi_rready), word_t'(gate_rready));

      // payloads while their channel is valid
      if (axi_awvalid === 1'b1) begin
        compare("axi_awid", word_t'(axi_awid), word_t'(gate_awid));
        compare("axi_awaddr", word_t'(axi_awaddr), word_t'(gate_awaddr));
        compare("axi_awlen", word_t'(axi_awlen), word_t'(gate_awlen));
        compare("axi_awsize", word_t'(axi_awsize), word_t'(gate_awsize));
        compare("axi_awburst", word_t'(axi_awburst), word_t'(gate_awburst));
        compare("axi_awlock", word_t'(axi_awlock), word_t'(gate_awlock));
        compare("axi_awcache", word_t'(axi_awcache), word_t'(gate_awcache));
        compare("axi_awprot", word_t'(axi_awprot), word_t'(gate_awprot));
      end
      if (axi_wvalid === 1'b1) begin
        compare("axi_wdata", axi_wdata, gate_wdata);
        compare("axi_wstrb", word_t'(axi_wstrb), word_t'(gate_wstrb));
        compare("axi_wlast", word_t'(axi_wlast), word_t'(gate_wlast));
      end
      if (axi_arvalid === 1'b1) begin
        compare("axi_arid", word_t'(axi_arid), word_t'(gate_arid));
        compare("axi_araddr", word_t'(axi_araddr), word_t'(gate_araddr));
        compare("axi_arlen", word_t'(axi_arlen), word_t'(gate_arlen));
        compare("axi_arsize", word_t'(axi_arsize), word_t'(gate_arsize));
        compare("axi_arburst", word_t'(axi_arburst), word_t'(gate_arburst));
        compare("axi_arlock", word_t'(axi_arlock), word_t'(gate_arlock));
        compare("axi_arcache", word_t'(axi_arcache), word_t'(gate_arcache));
        compare("axi_arprot", word_t'(axi_arprot), word_t'(gate_arprot));
      end
      cycles_compared++;
    end else begin
      reset_cycles_seen++;
    end
  end

  final begin
    $display("gls: macro controls unknown at %0d edges in reset and %0d after it",
             dgf_gls_pkg::reset_unknown_controls, dgf_gls_pkg::late_unknown_controls);
    $display("gls: %0d cycles of netlist outputs compared with the rtl core", cycles_compared);
  end

endmodule

bind tb dgf_gls_shadow gls (
    .clk         (clk),
    .rst_n       (rst_n),
    .axi_awready (axi_awready),
    .axi_wready  (axi_wready),
    .axi_bid     (axi_bid),
    .axi_bresp   (axi_bresp),
    .axi_bvalid  (axi_bvalid),
    .axi_arready (axi_arready),
    .axi_rid     (axi_rid),
    .axi_rdata   (axi_rdata),
    .axi_rresp   (axi_rresp),
    .axi_rlast   (axi_rlast),
    .axi_rvalid  (axi_rvalid),
    .msip        (msip),
    .mtip        (mtip),
    .meip        (meip),
    .seip        (seip),
    .mtime_bus   (mtime_bus),
    .reset_vector(reset_vector),
    .hart_id     (hart_id),
    .axi_awid    (axi_awid),
    .axi_awaddr  (axi_awaddr),
    .axi_awlen   (axi_awlen),
    .axi_awsize  (axi_awsize),
    .axi_awburst (axi_awburst),
    .axi_awlock  (axi_awlock),
    .axi_awcache (axi_awcache),
    .axi_awprot  (axi_awprot),
    .axi_awvalid (axi_awvalid),
    .axi_wdata   (axi_wdata),
    .axi_wstrb   (axi_wstrb),
    .axi_wlast   (axi_wlast),
    .axi_wvalid  (axi_wvalid),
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
    .axi_rready  (axi_rready)
);
/* verilator coverage_on */
