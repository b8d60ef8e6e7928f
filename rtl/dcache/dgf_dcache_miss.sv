module dgf_dcache_miss
  import dgf_pkg::*;
  import dgf_dcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // allocation by the lookup
    input  logic                       allocate,
    input  mshr_id_t                   allocate_id,
    input  line_addr_t                 allocate_line,
    input  dc_way_t                    allocate_way,
    input  logic                       allocate_prefetch,
    input  logic                       load_hit,
    input  dc_set_t                    load_hit_set,
    input  dc_way_t                    load_hit_way,
    input  logic                       demote,
    input  mshr_id_t                   demote_id,
    output logic        [DC_MSHRS-1:0] prefetch,
    output mshr_state_e [DC_MSHRS-1:0] state,
    output line_addr_t  [DC_MSHRS-1:0] line,
    output dc_way_t     [DC_MSHRS-1:0] way,
    output dc_way_t                    victim_pointer,
    output logic                       miss_event,

    // accesses in flight and the eviction, which a victim waits for
    input logic    s1_valid,
    input dc_set_t s1_set,
    input logic    s2_valid,
    input dc_set_t s2_set,
    input logic    s3_valid,
    input dc_set_t s3_set,
    input logic    evict_busy,
    input dc_set_t evict_set,
    input dc_way_t evict_way,
    input logic    evict_done,
    input mshr_id_t evict_id,

    // one dirty probe a cycle, shared with the clean walk
    input  dc_set_t              clean_set,
    input  logic    [DcWays-1:0] probe_dirty,
    output logic                 probe_for_mshr,
    output dc_set_t              probe_set,

    // requests to the l2; a line in the write-back buffer is not asked for again
    input  logic                      wb_busy,
    input  line_addr_t                wb_line,
    input  logic                      request_taken,
    input  mshr_id_t                  request_id,
    output logic       [DC_MSHRS-1:0] send_ready,
    output logic       [DC_MSHRS-1:0] evict_pending,

    // line responses, installed over four cycles
    input  logic                        line_response,
    input  mshr_id_t                    response_id,
    input  logic     [LINE_BYTES*8-1:0] response_data,
    input  logic                        response_error,
    output logic                        install_active,
    output logic                        install_error,
    output logic     [  DcRowWidth-1:0] install_phase,
    output dc_set_t                     install_set,
    output dc_way_t                     install_way,
    output dc_tag_t                     install_tag,
    output dc_row_t                     install_row,
    output logic                        install_prefetch,
    output logic                        refill_valid,
    output mshr_id_t                    refill_mshr,
    output logic                        refill_error
);

  logic allocate_open;
  logic [DC_MSHRS-1:0] check_clear;
  mshr_id_t probe_mshr;
  mshr_id_t install_mshr;
  logic [LINE_BYTES*8-1:0] refill_buffer;
  logic [DC_MSHRS-1:0] wb_hold;
  logic [DC_MSHRS-1:0][FillHoldWidth-1:0] hold_count;

  assign install_tag = line[install_mshr][PADDR_W-1:PAGE_OFFSET_W];
  assign install_row = refill_buffer[DcRowBits-1:0];
  assign install_prefetch = prefetch[install_mshr];

  // a victim is looked at once nothing in flight may still write its set
  always_comb begin
    for (int m = 0; m < DC_MSHRS; m++) begin
      send_ready[m] = (state[m] == MSHR_SEND) && !(wb_busy && wb_hold[m]);
      evict_pending[m] = (state[m] == MSHR_EVICT);
      check_clear[m] = !(s1_valid && (s1_set == line[m][PAGE_OFFSET_W-1:LINE_OFFSET_W])) &&
          !(s2_valid && (s2_set == line[m][PAGE_OFFSET_W-1:LINE_OFFSET_W])) &&
          !(s3_valid && (s3_set == line[m][PAGE_OFFSET_W-1:LINE_OFFSET_W])) &&
          !(evict_busy && (evict_set == line[m][PAGE_OFFSET_W-1:LINE_OFFSET_W]) &&
            (evict_way == way[m]));
    end
  end

  always_comb begin
    probe_for_mshr = 1'b0;
    probe_mshr = '0;
    for (int m = DC_MSHRS - 1; m >= 0; m--) begin
      if ((state[m] == MSHR_CHECK) && check_clear[m]) begin
        probe_for_mshr = 1'b1;
        probe_mshr = mshr_id_t'(m);
      end
    end
  end

  assign probe_set = probe_for_mshr ? line[probe_mshr][PAGE_OFFSET_W-1:LINE_OFFSET_W] : clean_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '{default: MSHR_FREE};
      hold_count <= '0;
      victim_pointer <= '0;
      miss_event <= 1'b0;
      prefetch <= '0;
    end else begin
      miss_event <= allocate && !allocate_prefetch;
      // a demand miss that joins a prefetch makes the line its own
      if (demote) prefetch[demote_id] <= 1'b0;
      if (allocate_open) prefetch[allocate_id] <= allocate_prefetch;
      for (int m = 0; m < DC_MSHRS; m++) begin
        case (state[m])
          MSHR_CHECK:
          if (probe_for_mshr && (probe_mshr == mshr_id_t'(m))) begin
            state[m] <= probe_dirty[way[m]] ? MSHR_EVICT : MSHR_SEND;
          end
          MSHR_EVICT: if (evict_done && (evict_id == mshr_id_t'(m))) state[m] <= MSHR_SEND;
          MSHR_SEND: if (request_taken && (request_id == mshr_id_t'(m))) state[m] <= MSHR_WAIT;
          MSHR_WAIT: if (line_response && (response_id == mshr_id_t'(m))) state[m] <= MSHR_FILL;
          // a demand line keeps its way for a while, so the younger misses of a crowded set
          // cannot evict it before its loads replay
          MSHR_FILL:
          if (install_active && (install_phase == 2'd3) && (install_mshr == mshr_id_t'(m))) begin
            state[m] <= (prefetch[m] || install_error) ? MSHR_FREE : MSHR_HOLD;
            hold_count[m] <= FillHoldWidth'(FillHold - 1);
          end
          MSHR_HOLD: begin
            hold_count[m] <= hold_count[m] - 1'b1;
            if ((hold_count[m] == '0) || (load_hit && (load_hit_way == way[m]) &&
                (load_hit_set == line[m][PAGE_OFFSET_W-1:LINE_OFFSET_W]))) begin
              state[m] <= MSHR_FREE;
            end
          end
          default: ;
        endcase
      end
      if (allocate) begin
        state[allocate_id] <= MSHR_CHECK;
        victim_pointer <= victim_pointer + 1'b1;
      end
    end
  end

  // the lowest free register is written by every lookup, and the late allocate only moves its
  // state. no reader looks at the line, way, prefetch or hold bit of a free register
  assign allocate_open = (state[allocate_id] == MSHR_FREE);

  always_ff @(posedge clk) begin
    if (allocate_open) begin
      line[allocate_id] <= allocate_line;
      way[allocate_id]  <= allocate_way;
    end
  end

  // a line enters the write-back buffer only while a lookup of it cannot allocate (it is dirty
  // in a reserved way, or valid), so the buffer is compared once, at allocation, and the buffer
  // keeps its line until it is idle again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_hold <= '0;
    end else begin
      if (!wb_busy) wb_hold <= '0;
      if (allocate_open) wb_hold[allocate_id] <= wb_busy && (wb_line == allocate_line);
    end
  end

  // install, four rows from the buffer; a failed fill runs the same steps and writes nothing
  always_ff @(posedge clk) begin
    // the set and way are held from the response, which keeps the miss register select off the
    // data port arbitration
    if (line_response) begin
      install_mshr  <= response_id;
      install_error <= response_error;
      install_set   <= line[response_id][PAGE_OFFSET_W-1:LINE_OFFSET_W];
      install_way   <= way[response_id];
    end
  end

  // the buffer moves a row down every cycle, so the row to write is always the lowest. it holds
  // nothing of use outside an install, and an install always starts with a load
  always_ff @(posedge clk) begin
    if (line_response) begin
      refill_buffer <= response_data;
    end else begin
      refill_buffer <= {refill_buffer[DcRowBits-1:0], refill_buffer[LINE_BYTES*8-1:DcRowBits]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_active <= 1'b0;
      install_phase <= '0;
      refill_valid <= 1'b0;
      refill_mshr <= '0;
      refill_error <= 1'b0;
    end else begin
      refill_valid <= install_active && (install_phase == 2'd3);
      refill_mshr  <= install_mshr;
      refill_error <= install_error;
      if (line_response) begin
        install_active <= 1'b1;
        install_phase  <= '0;
      end else if (install_active) begin
        install_phase <= install_phase + 1'b1;
        if (install_phase == 2'd3) install_active <= 1'b0;
      end
    end
  end

endmodule
