module dgf_ram_1r1w_macro
  import dgf_ram_macro_pkg::*;
#(
    parameter int unsigned KIND = 0,
    localparam macro_shape_t Shape = register_file_shape(KIND),
    localparam int unsigned AddrWidth = $clog2(Shape.depth)
) (
    input  logic                   clk,
    input  logic                   read_en,
    input  logic [  AddrWidth-1:0] read_addr,
    output logic [Shape.width-1:0] read_data,
    input  logic                   write_en,
    input  logic [  AddrWidth-1:0] write_addr,
    input  logic [Shape.width-1:0] write_data
);

  // whole-word writes only
  logic [Shape.width-1:0] write_mask;
  assign write_mask = '1;

  case (KIND)
    0: begin : g_fakeregfile_128x64
      fakeregfile_128x64 macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (read_en),
          .raddr_in (read_addr),
          .rdata_out(read_data),
          .wen_in   (write_en),
          .waddr_in (write_addr),
          .wdata_in (write_data),
          .wmask_in (write_mask)
      );
    end
    1: begin : g_fakeregfile_32x46
      fakeregfile_32x46 macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (read_en),
          .raddr_in (read_addr),
          .rdata_out(read_data),
          .wen_in   (write_en),
          .waddr_in (write_addr),
          .wdata_in (write_data),
          .wmask_in (write_mask)
      );
    end
    default:
    begin : g_fakeregfile_64x64
      fakeregfile_64x64 macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (read_en),
          .raddr_in (read_addr),
          .rdata_out(read_data),
          .wen_in   (write_en),
          .waddr_in (write_addr),
          .wdata_in (write_data),
          .wmask_in (write_mask)
      );
    end
  endcase

endmodule
