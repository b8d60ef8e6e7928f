module dgf_issue_regfile
  import dgf_pkg::*;
#(
    parameter int REGS = INT_PREGS,
    parameter int READS = 8,
    parameter int WRITES = NUM_INT_WB,
    // register 0 reads as zero and is never written
    parameter bit ZERO_REG = 1'b1
) (
    input logic clk,

    input  preg_t [READS-1:0] read_addr,
    output xlen_t [READS-1:0] read_data,

    input logic  [WRITES-1:0] write_valid,
    input preg_t [WRITES-1:0] write_addr,
    input xlen_t [WRITES-1:0] write_data
);

  localparam int First = ZERO_REG ? 1 : 0;
  localparam int IndexW = $clog2(REGS);

  xlen_t [REGS-1:0] regs;

  // each register is clocked only when a port writes it; write ports never
  // target one register in the same cycle
  for (genvar r = First; r < REGS; r++) begin : g_reg
    logic  [WRITES-1:0] hit;
    xlen_t              data;
    logic               write_clk;
    always_comb begin
      data = '0;
      for (int w = 0; w < WRITES; w++) begin
        hit[w] = write_valid[w] && write_addr[w] == preg_t'(r);
        data |= {XLEN{hit[w]}} & write_data[w];
      end
    end
    dgf_clock_gate u_gate (
        .clk        (clk),
        .enable     (|hit),
        .test_enable(1'b0),
        .gated_clk  (write_clk)
    );
    xlen_t value;
    always_ff @(posedge write_clk) value <= data;
    assign regs[r] = value;
  end

  if (ZERO_REG) begin : g_zero
    assign regs[0] = '0;
  end

  always_comb begin
    for (int p = 0; p < READS; p++) begin
      read_data[p] = (int'(read_addr[p]) < REGS) ? regs[read_addr[p][IndexW-1:0]] : '0;
    end
  end

endmodule
