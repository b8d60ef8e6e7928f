/* verilator coverage_off */
// clocked processes update shared state in order, as testbench code does
/* verilator lint_off BLKSEQ */
module dgf_tb_irq
  import dgf_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        msip,
    output logic        mtip,
    output logic        meip,
    output logic        seip,
    output logic [63:0] mtime_out
);

  localparam int Lines = 3;

  // random pulses: bit 0 meip, bit 1 seip, bit 2 msip
  int unsigned                 pulse_lines = 0;
  int unsigned                 pulse_gap = 2000;
  int unsigned                 pulse_min = 20;
  int unsigned                 pulse_max = 200;
  longint unsigned             next_edge        [Lines];
  logic            [Lines-1:0] pulse;
  logic            [Lines-1:0] level;
  logic            [      2:0] control;
  int unsigned                 skew;

  initial begin
    void'($value$plusargs("irq_lines=%h", pulse_lines));
    void'($value$plusargs("irq_gap=%d", pulse_gap));
    void'($value$plusargs("irq_pulse_min=%d", pulse_min));
    void'($value$plusargs("irq_pulse_max=%d", pulse_max));
    if (pulse_gap < 2) pulse_gap = 2;
    if (pulse_min < 1) pulse_min = 1;
    if (pulse_max < pulse_min) pulse_max = pulse_min;
  end

  // timer
  always @(posedge clk) begin
    if (!rst_n) mtime = 0;
    else mtime++;
  end
  assign mtime_out = mtime;

  // pulse generator
  always @(posedge clk) begin
    if (!rst_n) begin
      pulse <= '0;
      for (int i = 0; i < Lines; i++) next_edge[i] = cycle + longint'($urandom_range(pulse_gap, 1));
    end else begin
      for (int i = 0; i < Lines; i++) begin
        if (pulse_lines[i] && cycle >= next_edge[i]) begin
          pulse[i] <= !pulse[i];
          if (pulse[i]) next_edge[i] = cycle + longint'($urandom_range(pulse_gap, pulse_gap / 2));
          else next_edge[i] = cycle + longint'($urandom_range(pulse_max, pulse_min));
        end
      end
    end
  end

  // the lines are asynchronous to the core, so they change away from the clock edge
  always @(posedge clk) begin
    control = io_regs[io_index(IntControl)][2:0];
    level = control | pulse;
    skew = 1 + $urandom_range(3);
    // verilator lint_off ZERODLY
    #skew;
    // verilator lint_on ZERODLY
    meip = level[0];
    seip = level[1];
    msip = level[2];
  end

  assign mtip = rst_n && mtime >= io_regs[io_index(MtimeCmp)];

endmodule
/* verilator lint_on BLKSEQ */
/* verilator coverage_on */
