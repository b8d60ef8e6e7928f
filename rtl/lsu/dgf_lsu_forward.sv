module dgf_lsu_forward
  import dgf_pkg::*;
  import dgf_lsu_pkg::*;
(
    // lanes that each store entry writes for the load in DC2
    input logic   [SQ_DEPTH-1:0][7:0] match,
    input logic   [SQ_DEPTH-1:0]      below,
    input xlen_t                      data        [SQ_DEPTH],
    input logic   [SQ_DEPTH-1:0]      atomic_entry,
    input logic   [SQ_DEPTH-1:0]      data_missing,
    input sq_id_t                     head,

    output logic   [7:0] lanes,
    output xlen_t        value,
    output logic         data_wait,
    output sq_id_t       data_wait_sq,
    output logic         atomic,
    output sq_id_t       atomic_sq
);

  // the youngest older store of each lane, where below marks the entries under the load's own
  always_comb begin
    logic [7:0] std_lanes;
    logic [7:0] atomic_lanes;
    logic [SQ_DEPTH-1:0][7:0] select;
    logic [SQ_IDX_W-1:0] std_index;
    logic [SQ_IDX_W-1:0] atomic_index;
    std_lanes    = '0;
    atomic_lanes = '0;
    std_index    = '0;
    atomic_index = '0;
    value        = '0;
    for (int b = 0; b < 8; b++) begin
      logic [SQ_DEPTH-1:0] lane;
      logic [SQ_DEPTH-1:0] pick;
      for (int e = 0; e < SQ_DEPTH; e++) lane[e] = match[e][b];
      pick = (|(lane & below)) ? sq_highest_one(lane & below) : sq_highest_one(lane & ~below);
      for (int e = 0; e < SQ_DEPTH; e++) select[e][b] = pick[e];
      lanes[b] = |lane;
      for (int e = 0; e < SQ_DEPTH; e++) begin
        if (pick[e]) begin
          value[b*8+:8] = value[b*8+:8] | data[e][b*8+:8];
        end
      end
      atomic_lanes[b] = |(pick & atomic_entry);
      std_lanes[b]    = |(pick & data_missing);
    end
    for (int b = 7; b >= 0; b--) begin
      logic [SQ_DEPTH-1:0] column;
      for (int e = 0; e < SQ_DEPTH; e++) column[e] = select[e][b];
      if (std_lanes[b]) std_index = sq_encode(column);
      if (atomic_lanes[b]) atomic_index = sq_encode(column);
    end
    data_wait    = |std_lanes;
    data_wait_sq = sq_entry_id(std_index, head);
    atomic    = |atomic_lanes;
    atomic_sq = sq_entry_id(atomic_index, head);
  end

endmodule
