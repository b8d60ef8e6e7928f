module dgf_rename_output
  import dgf_pkg::*;
  import dgf_rename_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic kill,

    // the group leaving R2
    input  logic                    r2_fire,
    input  logic        [Width-1:0] r2_valid,
    input  renamed_op_t [Width-1:0] r2_renamed,
    input  preg_t                   r2_third_psrc,
    input  brmask_t                 branch_clear,
    output logic                    out_drain,

    // dispatch
    output logic        [Width-1:0] valid,
    output renamed_op_t [Width-1:0] op,
    output steer_t      [Width-1:0] steer,
    input  logic        [      2:0] taken,

    // ready bits of the sources
    output preg_t [Lookups-1:0] lookup_preg,
    output logic  [Lookups-1:0] lookup_fp,
    input  logic  [Lookups-1:0] ready_lookup
);

  logic [Width-1:0][2:0] r2_rank;
  logic [2:0] r2_count;
  steer_t [Width-1:0] r2_steer;
  logic [Width-1:0] out_valid;
  renamed_op_t [Width-1:0] out_op;
  steer_t [Width-1:0] out_steer;
  brmask_t [Width-1:0] out_brmask;
  preg_t out_third;
  logic out_clk;
  logic [Width-1:0][2:0] out_rank;
  logic [Width-1:0] out_taken;
  logic [2:0] out_count;
  logic [Width-1:0] out_level;
  logic [2:0] out_left;

  // each op's rank among the valid ones and the count are registered, so dispatch's valid bits
  // and operand selects start at flops
  always_comb begin
    logic [2:0] rank;
    rank = '0;
    for (int position = 0; position < Width; position++) begin
      r2_rank[position] = rank;
      r2_steer[position] = macro_steer(r2_renamed[position].m);
      rank = rank + 3'(r2_valid[position]);
    end
    r2_count = rank;
  end

  always_comb begin
    for (int position = 0; position < Width; position++) begin
      out_taken[position] = out_valid[position] && (out_rank[position] < taken);
    end
  end

  assign out_drain = (taken >= out_count);
  assign out_left  = out_count - taken;

  always_ff @(posedge clk) begin
    if (!rst_n || kill) begin
      out_valid <= '0;
      out_count <= '0;
      out_level <= '0;
      out_rank  <= '0;
    end else if (r2_fire) begin
      out_valid <= r2_valid;
      out_count <= r2_count;
      for (int slot = 0; slot < Width; slot++) out_level[slot] <= r2_count > 3'(slot);
      out_rank <= r2_rank;
    end else begin
      out_valid <= out_valid & ~out_taken;
      out_count <= out_left;
      for (int slot = 0; slot < Width; slot++) out_level[slot] <= out_left > 3'(slot);
      for (int position = 0; position < Width; position++) begin
        out_rank[position] <= out_rank[position] - taken;
      end
    end
  end

  dgf_clock_gate out_gate (
      .clk        (clk),
      .enable     (r2_fire),
      .test_enable(1'b0),
      .gated_clk  (out_clk)
  );

  always_ff @(posedge out_clk) begin
    out_op    <= r2_renamed;
    out_steer <= r2_steer;
    out_third <= r2_third_psrc;
  end

  always_ff @(posedge clk) begin
    for (int position = 0; position < Width; position++) begin
      out_brmask[position] <= r2_fire ? r2_renamed[position].brmask :
          out_brmask[position] & ~branch_clear;
    end
  end

  // ready bits come straight from the scoreboard, which dispatch updates
  // with the same cycle's wakeups and cancels
  always_comb begin
    lookup_preg[ThirdLookup] = out_third;
    lookup_fp[ThirdLookup]   = 1'b1;
    for (int position = 0; position < Width; position++) begin
      lookup_preg[2*position+0] = out_op[position].psrc1;
      lookup_fp[2*position+0]   = out_op[position].m.rs1_valid && out_op[position].m.rs1_fp;
      lookup_preg[2*position+1] = out_op[position].psrc2;
      lookup_fp[2*position+1]   = out_op[position].m.rs2_valid && out_op[position].m.rs2_fp;
    end
  end

  always_comb begin
    op    = '0;
    steer = '0;
    for (int slot = 0; slot < Width; slot++) begin
      valid[slot] = out_level[slot];
      for (int position = slot; position < Width; position++) begin
        if (out_valid[position] && out_rank[position] == 3'(slot)) begin
          op[slot] = out_op[position];
          steer[slot] = out_steer[position];
          op[slot].brmask = out_brmask[position];
          op[slot].psrc1_ready = ready_lookup[2*position+0];
          op[slot].psrc2_ready = ready_lookup[2*position+1];
          if (out_op[position].m.rs3_valid) begin
            op[slot].psrc3 = out_third;
            op[slot].psrc3_ready = ready_lookup[ThirdLookup];
          end else begin
            op[slot].psrc3_ready = 1'b1;
          end
        end
      end
    end
  end

endmodule
