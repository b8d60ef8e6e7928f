module dgf_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_enable,
    output logic gated_clk
);

`ifdef DGF_ASAP7
  ICGx1_ASAP7_75t_R gate_cell (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_enable),
      .GCLK(gated_clk)
  );
`else
  logic enable_latched;

  // transparent while the clock is low, so the enable cannot glitch the high phase
  always_latch begin
    if (!clk) begin
      enable_latched = enable || test_enable;
    end
  end

  assign gated_clk = clk && enable_latched;
`endif

endmodule
