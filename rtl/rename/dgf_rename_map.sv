module dgf_rename_map
  import dgf_pkg::*;
#(
    parameter int unsigned READS = 16,
    localparam int unsigned FpWidth = $clog2(FP_PREGS),
    localparam int unsigned SnapshotWidth = 31 * PREG_W + 32 * FpWidth
) (
    input logic clk,
    input logic rst_n,

    // lookups of the speculative map
    input  areg_t [READS-1:0] read_areg,
    input  logic  [READS-1:0] read_fp,
    output preg_t [READS-1:0] read_preg,

    // renamed destinations, later slots younger
    input logic  [RENAME_WIDTH-1:0] write_valid,
    input logic  [RENAME_WIDTH-1:0] write_fp,
    input areg_t [RENAME_WIDTH-1:0] write_areg,
    input preg_t [RENAME_WIDTH-1:0] write_preg,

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
  preg_t    [31:1] committed_int_map;
  fp_preg_t [31:0] committed_fp_map;

  assign snapshot = {int_map, fp_map};

  // lookups
  always_comb begin
    for (int port = 0; port < READS; port++) begin
      if (read_fp[port]) begin
        read_preg[port] = PREG_W'(fp_map[read_areg[port]]);
      end else if (read_areg[port] == '0) begin
        read_preg[port] = '0;
      end else begin
        read_preg[port] = int_map[read_areg[port]];
      end
    end
  end

  // speculative map
  always_ff @(posedge clk) begin
    if (restore_committed) begin
      int_map <= committed_int_map;
      fp_map  <= committed_fp_map;
    end else if (restore_checkpoint) begin
      {int_map, fp_map} <= restore_snapshot;
    end else begin
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        if (write_valid[slot] && write_fp[slot]) begin
          fp_map[write_areg[slot]] <= FpWidth'(write_preg[slot]);
        end else if (write_valid[slot] && write_areg[slot] != '0) begin
          int_map[write_areg[slot]] <= write_preg[slot];
        end
      end
    end
  end

  // committed map, reset to the identity mapping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int areg = 1; areg < 32; areg++) begin
        committed_int_map[areg] <= PREG_W'(areg);
      end
      for (int areg = 0; areg < 32; areg++) begin
        committed_fp_map[areg] <= FpWidth'(areg);
      end
    end else begin
      for (int slot = 0; slot < COMMIT_WIDTH; slot++) begin
        if (commit_valid[slot] && commit_fp[slot]) begin
          committed_fp_map[commit_areg[slot]] <= FpWidth'(commit_preg[slot]);
        end else if (commit_valid[slot] && commit_areg[slot] != '0) begin
          committed_int_map[commit_areg[slot]] <= commit_preg[slot];
        end
      end
    end
  end

endmodule
