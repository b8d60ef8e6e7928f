module dgf_dcache_load
  import dgf_pkg::*;
  import dgf_dcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // load pipe
    input  logic                         load_valid,
    input  logic     [PAGE_OFFSET_W-1:3] load_index,
    input  logic                         load_kill,
    input  logic                         tag_granted,
    output logic                         dc1_valid,
    output logic                         load_hit,
    output logic                         load_miss,
    output logic                         load_nack,
    output mshr_id_t                     load_mshr,
    output xlen_t                        load_data,

    // the lookup in DC1
    input logic     lookup_hit,
    input dc_way_t  hit_way,
    input logic     lookup_match,
    input logic     match_filling,
    input mshr_id_t match_id,
    input logic     allocate,
    input mshr_id_t free_id,

    // other users of the ways, in order of priority
    input  logic                                install_writes,
    input  dc_set_t                             install_set,
    input  dc_way_t                             install_way,
    input  logic    [           DcRowWidth-1:0] install_phase,
    input  dc_row_t                             install_row,
    input  logic                                s2_valid,
    input  logic                                s2_bypass,
    input  dc_way_t                             s2_way,
    input  logic    [DcSetWidth+DcRowWidth-1:0] s2_row_addr,
    input  logic                                s3_valid,
    input  logic                                s3_writes,
    input  dc_way_t                             s3_way,
    input  logic    [DcSetWidth+DcRowWidth-1:0] s3_row_addr,
    input  logic                                s3_write,
    input  dc_row_t                             s3_merged_row,
    input  logic                                evict_rows_wanted,
    input  dc_set_t                             evict_set,
    input  dc_way_t                             evict_way,
    input  logic    [           DcRowWidth-1:0] evict_row,
    output logic                                evict_read,
    output dc_row_t                             way_row,

    // data arrays
    output logic    [DcWays-1:0]                            data_en,
    output logic    [DcWays-1:0]                            data_we,
    output logic    [DcWays-1:0][DcSetWidth+DcRowWidth-1:0] data_addr,
    output dc_row_t [DcWays-1:0]                            data_wdata,
    input  dc_row_t [DcWays-1:0]                            data_rdata
);

  logic dc1_tag_ok;
  logic [PAGE_OFFSET_W-1:3] dc1_index;
  logic dc2_valid;
  load_result_e dc2_result;
  dc_way_t dc2_way;
  logic [DcSetWidth+DcRowWidth-1:0] dc2_row;
  logic dc2_half;
  mshr_id_t dc2_mshr;
  dc_way_t dc3_way;
  logic dc3_half;

  // an eviction reads only when stage 3 will be empty, so the two share one way select
  assign way_row = data_rdata[s3_valid?s3_way : evict_way];

  // data port arbitration, per way
  logic load_conflict;
  logic [DcWays-1:0] way_busy;

  always_comb begin
    for (int w = 0; w < DcWays; w++) begin
      way_busy[w] = (install_writes && (install_way == dc_way_t'(w))) ||
          (s3_valid && s3_writes && (s3_way == dc_way_t'(w))) ||
          (s2_valid && !s2_bypass && (s2_way == dc_way_t'(w)));
    end
  end

  assign load_conflict = way_busy[dc2_way];
  assign evict_read = evict_rows_wanted && !way_busy[evict_way] && !s2_valid &&
      !(dc2_valid && (dc2_result == LOAD_HIT) && (dc2_way == evict_way));

  dc_row_t write_row;
  assign write_row = install_writes ? install_row : s3_merged_row;

  always_comb begin
    for (int w = 0; w < DcWays; w++) begin
      data_en[w] = 1'b0;
      data_we[w] = 1'b0;
      data_addr[w] = dc2_row;
      data_wdata[w] = write_row;
      if (install_writes && (install_way == dc_way_t'(w))) begin
        data_en[w]   = 1'b1;
        data_we[w]   = 1'b1;
        data_addr[w] = {install_set, install_phase};
      end else if (s3_valid && s3_writes && (s3_way == dc_way_t'(w))) begin
        data_en[w]   = s3_write;
        data_we[w]   = 1'b1;
        data_addr[w] = s3_row_addr;
      end else if (s2_valid && !s2_bypass && (s2_way == dc_way_t'(w))) begin
        data_en[w]   = 1'b1;
        data_addr[w] = s2_row_addr;
      end else if (dc2_valid && (dc2_result == LOAD_HIT) && (dc2_way == dc_way_t'(w))) begin
        data_en[w]   = 1'b1;
        data_addr[w] = dc2_row;
      end else if (evict_read && (evict_way == dc_way_t'(w))) begin
        data_en[w]   = 1'b1;
        data_addr[w] = {evict_set, evict_row};
      end
    end
  end

  // load pipe
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dc1_valid <= 1'b0;
      dc2_valid <= 1'b0;
    end else begin
      dc1_valid <= load_valid;
      dc2_valid <= dc1_valid && !load_kill;
    end
  end

  always_ff @(posedge clk) begin
    dc1_index  <= load_index;
    dc1_tag_ok <= tag_granted;
    dc2_way    <= hit_way;
    dc2_row    <= dc1_index[PAGE_OFFSET_W-1:4];
    dc2_half   <= dc1_index[3];
    dc3_way    <= dc2_way;
    dc3_half   <= dc2_half;
    if (!dc1_tag_ok) begin
      dc2_result <= LOAD_NACK;
      dc2_mshr   <= '0;
    end else if (lookup_hit) begin
      dc2_result <= LOAD_HIT;
      dc2_mshr   <= '0;
    end else if (lookup_match && !match_filling) begin
      dc2_result <= LOAD_MISS;
      dc2_mshr   <= match_id;
    end else if (allocate) begin
      dc2_result <= LOAD_MISS;
      dc2_mshr   <= free_id;
    end else begin
      dc2_result <= LOAD_NACK;
      dc2_mshr   <= '0;
    end
  end

  assign load_hit = dc2_valid && (dc2_result == LOAD_HIT) && !load_conflict;
  assign load_miss = dc2_valid && (dc2_result == LOAD_MISS);
  assign load_nack = dc2_valid && ((dc2_result == LOAD_NACK) ||
      ((dc2_result == LOAD_HIT) && load_conflict));
  assign load_mshr = dc2_mshr;
  assign load_data = dc3_half ? data_rdata[dc3_way][127:64] : data_rdata[dc3_way][63:0];

endmodule
