// the gate-level test's model of the single-port macros, in place of the one in rtl/common/asap7
module dgf_asap7_ram_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [    WIDTH-1:0] wd_in,
    output logic [    WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] words[DEPTH];

  // An edge with unknown controls makes unknown every word that it may have written, as the
  // macro would. The netlist starts from unknown values, so this is expected in reset only.
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      dgf_gls_pkg::unknown_control($sformatf("%m"));
      if (we_in !== 1'b0) begin
        if ($isunknown(addr_in)) begin
          for (int i = 0; i < DEPTH; i++) words[i] <= 'x;
        end else begin
          words[addr_in] <= 'x;
        end
      end
      rd_out <= 'x;
    end else if (ce_in) begin
      if (we_in) begin
        words[addr_in] <= wd_in;
      end
      rd_out <= words[addr_in];
    end
  end

  initial begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int b = 0; b < WIDTH; b++) begin
        words[i][b] = 1'($urandom);
      end
    end
  end

endmodule
