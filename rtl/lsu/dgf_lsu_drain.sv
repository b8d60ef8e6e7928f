module dgf_lsu_drain
  import dgf_pkg::*;
  import dgf_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // committed stores up to commit_id; hold gives the shared read port to a fix-up
    input  sq_id_t commit_id,
    input  logic   hold,
    output sq_id_t drain_id,

    // the entry at drain_id
    input logic                    entry_atomic,
    input logic                    entry_split,
    input logic                    entry_io,
    input logic                    entry_half_landed,
    input logic      [        2:0] entry_offset,
    input mem_size_e               entry_size,
    input logic      [PADDR_W-1:3] entry_dw,
    input logic      [PADDR_W-1:3] entry_upper_dw,
    input xlen_t                   entry_data,

    // the entry whose write is staged
    input logic first_merged,
    input logic first_split,

    output logic                candidate,
    output logic                candidate_atomic,
    output logic                merge,
    output logic [SQ_IDX_W-1:0] merge_first,

    output logic                 store_valid,
    input  logic                 store_ready,
    output logic  [ PADDR_W-1:3] store_paddr,
    output xlen_t                store_data,
    output logic  [         7:0] store_mask,
    output logic                 store_uncached,
    output logic  [SQ_IDX_W-1:0] store_id
);

  typedef struct packed {
    logic                valid;
    logic [DW_W-1:0]     dw;
    xlen_t               data;
    logic [7:0]          lanes;
    logic                io;
    logic [SQ_IDX_W-1:0] first;
  } drain_t;

  drain_t stage;
  drain_t send;
  logic send_free;
  logic stage_move;
  logic stage_load;
  logic [7:0] candidate_lanes;
  logic [DW_W-1:0] candidate_dw;
  logic split_lo_staged;

  function automatic xlen_t lane_bits(logic [7:0] lanes);
    xlen_t bits;
    for (int b = 0; b < 8; b++) bits[b*8+:8] = {8{lanes[b]}};
    return bits;
  endfunction

  assign send_free = !send.valid || store_ready;
  // The upper write of a split store waits until the lower one has landed. Writes to two lines
  // can land in either order, and the landing does not say which half it was.
  assign candidate = (drain_id != commit_id) && !hold && !(split_lo_staged && !entry_half_landed);
  assign candidate_atomic = entry_atomic;
  assign candidate_lanes = access_lanes(entry_offset, entry_size, entry_split && split_lo_staged);
  assign candidate_dw = (entry_split && split_lo_staged) ? entry_upper_dw : entry_dw;
  assign merge = candidate && !entry_atomic && !entry_split && stage.valid && !stage.io &&
      !entry_io && !first_merged && !first_split && (stage.dw == candidate_dw) &&
      (drain_id.idx == SQ_IDX_W'(stage.first + 1'b1));
  assign merge_first = stage.first;
  assign stage_move = stage.valid && send_free && !merge;
  assign stage_load = candidate && !entry_atomic && !merge && (!stage.valid || stage_move);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage.valid     <= 1'b0;
      send.valid      <= 1'b0;
      drain_id        <= '0;
      split_lo_staged <= 1'b0;
    end else begin
      if (stage_move) send <= stage;
      else if (send.valid && store_ready) send.valid <= 1'b0;

      if (merge) begin
        stage.data <= (stage.data & ~lane_bits(
            candidate_lanes
        )) | (entry_data & lane_bits(
            candidate_lanes
        ));
        stage.lanes <= stage.lanes | candidate_lanes;
      end else if (stage_load) begin
        stage.valid <= 1'b1;
        stage.dw    <= candidate_dw;
        stage.data  <= entry_data;
        stage.lanes <= candidate_lanes;
        stage.io    <= entry_io;
        stage.first <= drain_id.idx;
      end else if (stage_move) begin
        stage.valid <= 1'b0;
      end

      // a split store takes the stage twice, lower half first
      if (stage_load && entry_split && !split_lo_staged) begin
        split_lo_staged <= 1'b1;
      end else begin
        if (stage_load && entry_split) split_lo_staged <= 1'b0;
        if ((candidate && (entry_atomic || merge)) ||
            (stage_load && !(entry_split && !split_lo_staged))) begin
          drain_id <= sq_add(drain_id, 3'd1);
        end
      end
    end
  end

  assign store_valid    = send.valid;
  assign store_paddr    = send.dw;
  assign store_data     = send.data;
  assign store_mask     = send.lanes;
  assign store_uncached = send.io;
  assign store_id       = send.first;

endmodule
