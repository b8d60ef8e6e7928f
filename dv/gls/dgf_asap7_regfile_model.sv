// the gate-level test's model of the register-file macros, in place of the one in rtl/common/asap7
module dgf_asap7_regfile_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 rclk,
    input  logic                 wclk,
    input  logic                 ren_in,
    input  logic [AddrWidth-1:0] raddr_in,
    output logic [    WIDTH-1:0] rdata_out,
    input  logic                 wen_in,
    input  logic [AddrWidth-1:0] waddr_in,
    input  logic [    WIDTH-1:0] wdata_in,
    input  logic [    WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] words[DEPTH];

  // unknown write controls make unknown every word that the write may have reached
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown({waddr_in, wmask_in}))) begin
      dgf_gls_pkg::unknown_control($sformatf("%m"));
      if (wen_in !== 1'b0) begin
        if ($isunknown(waddr_in)) begin
          for (int i = 0; i < DEPTH; i++) words[i] <= 'x;
        end else begin
          words[waddr_in] <= 'x;
        end
      end
    end else if (wen_in) begin
      words[waddr_in] <= (words[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      dgf_gls_pkg::unknown_control($sformatf("%m"));
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= words[raddr_in];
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
