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
  logic [SQ_DEPTH-1:0][7:0] select;
  logic [7:0] std_lanes;
  logic [7:0] atomic_lanes;

  always_comb begin
    value = '0;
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
  end

  // The lowest waiting lane names the store. Its index and wrap bit come from that lane's
  // one-hot column, so neither waits for a chain of lane compares. With no lane waiting, the ID
  // names entry 0.
  logic [7:0] std_first;
  logic [7:0] atomic_first;
  logic [SQ_DEPTH-1:0] std_column;
  logic [SQ_DEPTH-1:0] atomic_column;
  logic [SQ_DEPTH-1:0] from_head;

  always_comb begin
    logic std_seen;
    logic atomic_seen;
    std_seen    = 1'b0;
    atomic_seen = 1'b0;
    for (int b = 0; b < 8; b++) begin
      std_first[b]    = std_lanes[b] && !std_seen;
      atomic_first[b] = atomic_lanes[b] && !atomic_seen;
      std_seen        = std_seen || std_lanes[b];
      atomic_seen     = atomic_seen || atomic_lanes[b];
    end
    for (int e = 0; e < SQ_DEPTH; e++) begin
      std_column[e]    = |(select[e] & std_first);
      atomic_column[e] = |(select[e] & atomic_first);
      from_head[e]     = (e >= int'(head.idx));
    end
    data_wait = |std_lanes;
    data_wait_sq.idx = sq_encode(std_column);
    data_wait_sq.wrap = ((|(std_column & from_head)) || (!data_wait && from_head[0])) ?
        head.wrap : !head.wrap;
    atomic = |atomic_lanes;
    atomic_sq.idx = sq_encode(atomic_column);
    atomic_sq.wrap    = ((|(atomic_column & from_head)) || (!atomic && from_head[0])) ?
        head.wrap : !head.wrap;
  end

endmodule
