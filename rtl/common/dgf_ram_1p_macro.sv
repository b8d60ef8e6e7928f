module dgf_ram_1p_macro
  import dgf_ram_macro_pkg::*;
#(
    parameter int unsigned KIND = 0,
    localparam macro_shape_t Shape = single_port_shape(KIND),
    localparam int unsigned AddrWidth = $clog2(Shape.depth)
) (
    input  logic                   clk,
    input  logic                   en,
    input  logic                   we,
    input  logic [  AddrWidth-1:0] addr,
    input  logic [Shape.width-1:0] wdata,
    output logic [Shape.width-1:0] rdata
);

  case (KIND)
    0: begin : g_fakeram7_128x64
      fakeram7_128x64 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    1: begin : g_fakeram7_2048x39
      fakeram7_2048x39 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    2: begin : g_fakeram7_256x256
      fakeram7_256x256 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    3: begin : g_fakeram7_256x32
      fakeram7_256x32 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    4: begin : g_fakeram7_256x34
      fakeram7_256x34 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    5: begin : g_fakeram7_64x21
      fakeram7_64x21 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    6: begin : g_fakeram7_64x25
      fakeram7_64x25 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    7: begin : g_fakeram7_64x256
      fakeram7_64x256 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    8: begin : g_fakeram7_64x28
      fakeram7_64x28 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    9: begin : g_fakeram_256x128
      fakeram_256x128 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    10: begin : g_fakeram_256x64
      fakeram_256x64 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    11: begin : g_fakeram_32x46
      fakeram_32x46 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    12: begin : g_fakeram_512x8
      fakeram_512x8 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    13: begin : g_fakeram_64x20
      fakeram_64x20 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
    default:
    begin : g_fakeram_64x22
      fakeram_64x22 macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
  endcase

endmodule
