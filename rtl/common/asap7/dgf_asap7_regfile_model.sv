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

  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown({waddr_in, wmask_in}))) begin
      $error("%m: unknown write control wen_in=%b waddr_in=%h", wen_in, waddr_in);
    end else if (wen_in) begin
      words[waddr_in] <= (words[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      $error("%m: unknown read control ren_in=%b raddr_in=%h", ren_in, raddr_in);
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
