module dgf_rename_scoreboard
  import dgf_pkg::*;
#(
    parameter int unsigned LOOKUPS = 12
) (
    input logic clk,
    input logic rst_n,

    dgf_ready_if.sink ready,

    // registers allocated in R2 are not ready
    input logic  [RENAME_WIDTH-1:0] clear_valid,
    input logic  [RENAME_WIDTH-1:0] clear_fp,
    input preg_t [RENAME_WIDTH-1:0] clear_preg,

    input  preg_t [LOOKUPS-1:0] lookup_preg,
    input  logic  [LOOKUPS-1:0] lookup_fp,
    output logic  [LOOKUPS-1:0] lookup_ready
);

  localparam int unsigned FpWidth = $clog2(FP_PREGS);

  logic [INT_PREGS-1:0] int_ready;
  logic [ FP_PREGS-1:0] fp_ready;
  logic [INT_PREGS-1:0] int_set;
  logic [INT_PREGS-1:0] int_reset;
  logic [ FP_PREGS-1:0] fp_set;
  logic [ FP_PREGS-1:0] fp_reset;

  always_comb begin
    int_set   = '0;
    int_reset = '0;
    fp_set    = '0;
    fp_reset  = '0;
    for (int wake = 0; wake < ready.IntWakes; wake++) begin
      if (ready.int_wake_valid[wake]) int_set[ready.int_wake_pdst[wake]] = 1'b1;
    end
    for (int wake = 0; wake < ready.FpWakes; wake++) begin
      if (ready.fp_wake_valid[wake]) fp_set[FpWidth'(ready.fp_wake_pdst[wake])] = 1'b1;
    end
    for (int cancel = 0; cancel < ready.Cancels; cancel++) begin
      if (ready.cancel_valid[cancel] && ready.cancel_fp[cancel]) begin
        fp_reset[FpWidth'(ready.cancel_pdst[cancel])] = 1'b1;
      end else if (ready.cancel_valid[cancel]) begin
        int_reset[ready.cancel_pdst[cancel]] = 1'b1;
      end
    end
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      if (clear_valid[slot] && clear_fp[slot]) begin
        fp_reset[FpWidth'(clear_preg[slot])] = 1'b1;
      end else if (clear_valid[slot]) begin
        int_reset[clear_preg[slot]] = 1'b1;
      end
    end
    // p0 of the integer file is the constant zero
    int_reset[0] = 1'b0;
  end

  // a cancel or an allocation wins over a wakeup of the same register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      int_ready <= '1;
      fp_ready  <= '1;
    end else begin
      int_ready <= (int_ready | int_set) & ~int_reset;
      fp_ready  <= (fp_ready | fp_set) & ~fp_reset;
    end
  end

  always_comb begin
    for (int lookup = 0; lookup < LOOKUPS; lookup++) begin
      if (lookup_fp[lookup]) begin
        lookup_ready[lookup] = fp_ready[FpWidth'(lookup_preg[lookup])];
      end else begin
        lookup_ready[lookup] = int_ready[lookup_preg[lookup]];
      end
    end
  end

endmodule
