module dgf_rename_map
  import dgf_pkg::*;
#(
    parameter int unsigned READS = 13,
    localparam int unsigned FpWidth = $clog2(FP_PREGS),
    localparam int unsigned SnapshotWidth = 31 * PREG_W + 32 * FpWidth
) (
    input logic clk,
    input logic rst_n,

    // lookups see the writes of the group in R2
    input  areg_t [READS-1:0] read_areg,
    input  logic  [READS-1:0] read_fp,
    output preg_t [READS-1:0] read_preg,

    // renamed destinations of the group in R2, later slots younger; they are
    // written when the group leaves
    input logic  [RENAME_WIDTH-1:0] write_valid,
    input logic  [RENAME_WIDTH-1:0] write_fp,
    input areg_t [RENAME_WIDTH-1:0] write_areg,
    input preg_t [RENAME_WIDTH-1:0] write_preg,
    input logic                     write_fire,

    // committed destinations
    input logic  [COMMIT_WIDTH-1:0] commit_valid,
    input logic  [COMMIT_WIDTH-1:0] commit_fp,
    input areg_t [COMMIT_WIDTH-1:0] commit_areg,
    input preg_t [COMMIT_WIDTH-1:0] commit_preg,

    // speculative map for a checkpoint, and recovery
    output logic [SnapshotWidth-1:0] snapshot,
    input  logic                     restore_checkpoint,
    input  logic [SnapshotWidth-1:0] restore_snapshot,
    input  logic                     restore_committed
);

  typedef logic [FpWidth-1:0] fp_preg_t;

  // x0 is never stored; it always reads p0
  preg_t    [31:1] int_map;
  fp_preg_t [31:0] fp_map;
  preg_t    [31:1] int_ahead;
  fp_preg_t [31:0] fp_ahead;

  logic [RENAME_WIDTH-1:0] write_last;
  logic [COMMIT_WIDTH-1:0] commit_last;

  assign snapshot = {int_map, fp_map};

  // a write counts only when no younger slot names the same register, so an
  // entry selects among its writes without a priority chain
  always_comb begin
    for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
      write_last[slot] = write_valid[slot];
      for (int younger = slot + 1; younger < RENAME_WIDTH; younger++) begin
        if (write_valid[younger] && write_fp[younger] == write_fp[slot] &&
            write_areg[younger] == write_areg[slot]) begin
          write_last[slot] = 1'b0;
        end
      end
    end
    for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
      commit_last[slot] = commit_valid[slot];
      for (int younger = slot + 1; younger < COMMIT_WIDTH; younger++) begin
        if (commit_valid[younger] && commit_fp[younger] == commit_fp[slot] &&
            commit_areg[younger] == commit_areg[slot]) begin
          commit_last[slot] = 1'b0;
        end
      end
    end
  end

  // lookups
  always_comb begin
    for (int port = 0; port < READS; port++) begin
      if (read_fp[port]) begin
        read_preg[port] = PREG_W'(fp_ahead[read_areg[port]]);
      end else if (read_areg[port] == '0) begin
        read_preg[port] = '0;
      end else begin
        read_preg[port] = int_ahead[read_areg[port]];
      end
    end
  end

  // every entry sits behind its own clock gate
  for (genvar areg = 0; areg < 32; areg++) begin : g_fp
    logic hit;
    logic [FpWidth-1:0] written;
    logic entry_clk;
    logic enable;
    logic [FpWidth-1:0] next;
    fp_preg_t entry;
    logic committed_enable;
    logic committed_clk;
    fp_preg_t committed_next;
    fp_preg_t committed_entry;

    always_comb begin
      hit     = 1'b0;
      written = '0;
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        if (write_last[slot] && write_fp[slot] && write_areg[slot] == areg_t'(areg)) begin
          hit     = 1'b1;
          written = written | FpWidth'(write_preg[slot]);
        end
      end
    end

    always_comb begin
      enable = restore_committed || restore_checkpoint || (write_fire && hit);
      if (restore_committed) begin
        next = committed_entry;
      end else if (restore_checkpoint) begin
        next = restore_snapshot[FpWidth*areg+:FpWidth];
      end else begin
        next = written;
      end
    end

    dgf_clock_gate gate (
        .clk        (clk),
        .enable     (enable),
        .test_enable(1'b0),
        .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry <= next;
    end

    // committed map, reset to the identity mapping
    always_comb begin
      committed_enable = !rst_n;
      committed_next   = rst_n ? '0 : FpWidth'(areg);
      for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
        if (rst_n && commit_last[slot] && commit_fp[slot] && commit_areg[slot] == areg_t'(areg)) begin
          committed_enable = 1'b1;
          committed_next   = committed_next | FpWidth'(commit_preg[slot]);
        end
      end
    end

    dgf_clock_gate committed_gate (
        .clk        (clk),
        .enable     (committed_enable),
        .test_enable(1'b0),
        .gated_clk  (committed_clk)
    );

    always_ff @(posedge committed_clk) begin
      committed_entry <= committed_next;
    end

    assign fp_map[areg]   = entry;
    assign fp_ahead[areg] = hit ? written : entry;
  end

  for (genvar areg = 1; areg < 32; areg++) begin : g_int
    logic  hit;
    preg_t written;
    logic  entry_clk;
    logic  enable;
    preg_t next;
    preg_t entry;
    logic  committed_enable;
    logic  committed_clk;
    preg_t committed_next;
    preg_t committed_entry;

    always_comb begin
      hit     = 1'b0;
      written = '0;
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        if (write_last[slot] && !write_fp[slot] && write_areg[slot] == areg_t'(areg)) begin
          hit     = 1'b1;
          written = written | write_preg[slot];
        end
      end
    end

    always_comb begin
      enable = restore_committed || restore_checkpoint || (write_fire && hit);
      if (restore_committed) begin
        next = committed_entry;
      end else if (restore_checkpoint) begin
        next = restore_snapshot[32*FpWidth+PREG_W*(areg-1)+:PREG_W];
      end else begin
        next = written;
      end
    end

    dgf_clock_gate gate (
        .clk        (clk),
        .enable     (enable),
        .test_enable(1'b0),
        .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      entry <= next;
    end

    always_comb begin
      committed_enable = !rst_n;
      committed_next   = rst_n ? '0 : PREG_W'(areg);
      for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
        if (rst_n && commit_last[slot] && !commit_fp[slot] &&
            commit_areg[slot] == areg_t'(areg)) begin
          committed_enable = 1'b1;
          committed_next   = committed_next | commit_preg[slot];
        end
      end
    end

    dgf_clock_gate committed_gate (
        .clk        (clk),
        .enable     (committed_enable),
        .test_enable(1'b0),
        .gated_clk  (committed_clk)
    );

    always_ff @(posedge committed_clk) begin
      committed_entry <= committed_next;
    end

    assign int_map[areg]   = entry;
    assign int_ahead[areg] = hit ? written : entry;
  end

endmodule
