module dgf_dcache_writeback
  import dgf_pkg::*;
  import dgf_dcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // victims of miss registers, and the dirty probe shared with them
    input logic       [DC_MSHRS-1:0] evict_pending,
    input line_addr_t [DC_MSHRS-1:0] mshr_line,
    input dc_way_t    [DC_MSHRS-1:0] mshr_way,
    input logic                      probe_for_mshr,
    input logic       [  DcWays-1:0] probe_dirty,

    // the tag port, the row reads granted by the way ports, and the rows read
    input  logic                           tag_grant,
    input  dc_tag_entry_t [    DcWays-1:0] tag_rdata,
    input  logic                           row_read,
    input  dc_row_t                        row_data,
    output logic                           tag_wanted,
    output logic                           rows_wanted,
    output logic                           busy,
    output logic                           dirty_clear,
    output logic                           mshr_done,
    output mshr_id_t                       mshr_id,
    output dc_set_t                        set,
    output dc_way_t                        way,
    output logic          [DcRowWidth-1:0] row,

    // the buffer as seen by the request to the l2
    input  logic                                wb_taken,
    input  logic                                wb_acked,
    output writeback_state_e                    wb_state,
    output line_addr_t                          wb_line,
    output logic             [LINE_BYTES*8-1:0] wb_data,

    // fence.i clean
    input  logic    clean_request,
    output logic    clean_done,
    output dc_set_t clean_set
);

  evict_state_e state;
  logic for_mshr;
  logic [DcRowWidth:0] rows_read;
  logic capture;
  logic [DcRowWidth-1:0] capture_row;
  clean_state_e clean_state;
  logic clean_wants;
  dc_way_t clean_way;
  logic [DcWays-1:0] clean_dirty;
  logic start;
  logic start_mshr;
  mshr_id_t start_id;

  assign tag_wanted = (state == EVICT_TAG);
  assign rows_wanted = (state == EVICT_ROWS);
  assign busy = (state != EVICT_IDLE);
  assign dirty_clear = (state == EVICT_TAG_READ);
  assign mshr_done = (state == EVICT_LAST) && for_mshr;
  assign row = rows_read[DcRowWidth-1:0];

  // the clean walk takes the probe only when no miss register needs it
  assign clean_dirty = probe_for_mshr ? '0 : probe_dirty;
  always_comb begin
    clean_way = '0;
    for (int w = DcWays - 1; w >= 0; w--) begin
      if (clean_dirty[w]) clean_way = dc_way_t'(w);
    end
  end
  assign clean_wants = (clean_state == CLEAN_SCAN) && (|clean_dirty);

  always_comb begin
    start_id = '0;
    for (int m = DC_MSHRS - 1; m >= 0; m--) begin
      if (evict_pending[m]) start_id = mshr_id_t'(m);
    end
  end

  assign start_mshr = |evict_pending;
  assign start = (state == EVICT_IDLE) && (wb_state == WB_IDLE) && (start_mshr || clean_wants);

  // eviction: the tag for the address, then four rows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= EVICT_IDLE;
      capture <= 1'b0;
      wb_state <= WB_IDLE;
    end else begin
      capture <= row_read;
      case (state)
        EVICT_IDLE: if (start) state <= EVICT_TAG;
        EVICT_TAG: if (tag_grant) state <= EVICT_TAG_READ;
        EVICT_TAG_READ: begin
          state <= EVICT_ROWS;
          wb_state <= WB_FILL;
        end
        EVICT_ROWS: if (row_read && (rows_read == 3'd3)) state <= EVICT_LAST;
        EVICT_LAST: begin
          state <= EVICT_IDLE;
          wb_state <= WB_PENDING;
        end
        default: ;
      endcase
      if (wb_taken) wb_state <= WB_SENT;
      if (wb_acked) wb_state <= WB_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for_mshr <= start_mshr;
      mshr_id <= start_id;
      set <= start_mshr ? mshr_line[start_id][PAGE_OFFSET_W-1:LINE_OFFSET_W] : clean_set;
      way <= start_mshr ? mshr_way[start_id] : clean_way;
    end
    if (state == EVICT_TAG_READ) begin
      wb_line   <= {tag_rdata[way].tag, set};
      rows_read <= '0;
    end
    if (row_read) begin
      rows_read   <= rows_read + 1'b1;
      capture_row <= rows_read[DcRowWidth-1:0];
    end
    if (capture) begin
      wb_data[capture_row*DcRowBits+:DcRowBits] <= row_data;
    end
  end

  // fence.i clean walk over every set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_state <= CLEAN_IDLE;
      clean_set   <= '0;
      clean_done  <= 1'b0;
    end else begin
      clean_done <= 1'b0;
      case (clean_state)
        CLEAN_IDLE:
        if (clean_request) begin
          clean_state <= CLEAN_SCAN;
          clean_set   <= '0;
        end
        CLEAN_SCAN:
        if (!probe_for_mshr && !(|clean_dirty)) begin
          clean_set <= clean_set + 1'b1;
          if (clean_set == dc_set_t'(DcSets - 1)) clean_state <= CLEAN_FINISH;
        end
        CLEAN_FINISH:
        if ((state == EVICT_IDLE) && (wb_state == WB_IDLE)) begin
          clean_done  <= 1'b1;
          clean_state <= CLEAN_RELEASE;
        end
        default: if (!clean_request) clean_state <= CLEAN_IDLE;
      endcase
    end
  end

endmodule
