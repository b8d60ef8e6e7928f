module dgf_issue_read
  import dgf_pkg::*;
  import dgf_issue_pkg::*;
(
    input logic clk,

    input lane_op_t [       LANES-1:0]                  rf2,
    input logic     [SHARED_LANES-1:0][1:0][PORT_W-1:0] read_port,
    input preg_t    [SHARED_PORTS-1:0]                  port_addr,

    input logic  [NUM_INT_WB-1:0] int_wb_valid,
    input preg_t [NUM_INT_WB-1:0] int_wb_pdst,
    input xlen_t [NUM_INT_WB-1:0] int_wb_data,
    input logic  [ NUM_FP_WB-1:0] fp_wb_valid,
    input preg_t [ NUM_FP_WB-1:0] fp_wb_pdst,
    input xlen_t [ NUM_FP_WB-1:0] fp_wb_data,

    output xlen_t [LANES-1:0][SRCS-1:0] operand
);

  localparam int IntReads = SHARED_PORTS + 2;
  localparam int FpReads = 6;
  localparam int ReadSta = SHARED_PORTS;
  localparam int ReadStd = SHARED_PORTS + 1;
  localparam int FpReadFp1 = 3;
  localparam int FpReadStd = 5;

  function automatic xlen_t pick_int(xlen_t [NUM_INT_WB-1:0] data, logic [PORT_W-1:0] port);
    return (port < PORT_W'(NUM_INT_WB)) ? data[port] : '0;
  endfunction

  function automatic xlen_t pick_fp(xlen_t [NUM_FP_WB-1:0] data, logic [PORT_W-1:0] port);
    return (port < PORT_W'(NUM_FP_WB)) ? data[port[1:0]] : '0;
  endfunction

  preg_t [IntReads-1:0] int_read_addr;
  xlen_t [IntReads-1:0] int_read_data;
  preg_t [ FpReads-1:0] fp_read_addr;
  xlen_t [ FpReads-1:0] fp_read_data;

  always_comb begin
    for (int p = 0; p < SHARED_PORTS; p++) int_read_addr[p] = port_addr[p];
    int_read_addr[ReadSta] = rf2[LANE_STA].uop.psrc1;
    int_read_addr[ReadStd] = rf2[LANE_STD].uop.psrc2;
    for (int s = 0; s < 3; s++) fp_read_addr[s] = src_preg(rf2[LANE_FP0].uop, s);
    for (int s = 0; s < 2; s++) fp_read_addr[FpReadFp1+s] = src_preg(rf2[LANE_FP1].uop, s);
    fp_read_addr[FpReadStd] = rf2[LANE_STD].uop.psrc2;
  end

  dgf_issue_regfile #(
      .REGS    (INT_PREGS),
      .READS   (IntReads),
      .WRITES  (NUM_INT_WB),
      .ZERO_REG(1'b1)
  ) u_int_file (
      .clk        (clk),
      .read_addr  (int_read_addr),
      .read_data  (int_read_data),
      .write_valid(int_wb_valid),
      .write_addr (int_wb_pdst),
      .write_data (int_wb_data)
  );

  dgf_issue_regfile #(
      .REGS    (FP_PREGS),
      .READS   (FpReads),
      .WRITES  (NUM_FP_WB),
      .ZERO_REG(1'b0)
  ) u_fp_file (
      .clk        (clk),
      .read_addr  (fp_read_addr),
      .read_data  (fp_read_data),
      .write_valid(fp_wb_valid),
      .write_addr (fp_wb_pdst),
      .write_data (fp_wb_data)
  );

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < SRCS; s++) begin
        xlen_t file_data;
        logic  is_fp;
        is_fp = src_fp(rf2[l].uop, s);
        case (l)
          LANE_STA: file_data = int_read_data[ReadSta];
          LANE_STD: file_data = is_fp ? fp_read_data[FpReadStd] : int_read_data[ReadStd];
          LANE_FP0: file_data = fp_read_data[s];
          LANE_FP1: file_data = fp_read_data[FpReadFp1+(s%2)];
          default: begin
            file_data = (l < SHARED_LANES && s < 2) ?
                int_read_data[read_port[l%SHARED_LANES][s%2]] : '0;
          end
        endcase
        case (rf2[l].kind[s])
          SRC_FILE: operand[l][s] = file_data;
          SRC_RF2: begin
            operand[l][s] = is_fp ? pick_fp(fp_wb_data, rf2[l].port[s]) :
                pick_int(int_wb_data, rf2[l].port[s]);
          end
          default:  operand[l][s] = '0;
        endcase
      end
    end
  end

endmodule
