module dgf_dcache_request
  import dgf_pkg::*;
  import dgf_dcache_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sources, the write-back first
    input logic                          wb_pending,
    input line_addr_t                    wb_line,
    input logic       [LINE_BYTES*8-1:0] wb_data,
    input logic       [    DC_MSHRS-1:0] send_ready,
    input line_addr_t [    DC_MSHRS-1:0] mshr_line,
    input logic                          io_store_pending,
    input word_addr_t                    io_store_addr,
    input xlen_t                         io_store_data,
    input logic       [             7:0] io_store_mask,
    input logic                          io_load_pending,
    input paddr_t                        io_load_addr,
    input mem_size_e                     io_load_size,
    input logic                          prefetch_pending,
    input line_addr_t                    prefetch_line,

    output logic            take,
    output request_source_e source,
    output mshr_id_t        mshr,

    output logic                         req_valid,
    input  logic                         req_ready,
    output mem_kind_e                    req_kind,
    output paddr_t                       req_addr,
    output logic      [ L2_REQ_ID_W-1:0] req_id,
    output mem_size_e                    req_size,
    output logic      [  LINE_BYTES-1:0] req_mask,
    output logic      [LINE_BYTES*8-1:0] req_data
);

  logic any;
  logic [2:0] io_offset;
  mem_size_e io_size;

  always_comb begin
    mshr = '0;
    for (int m = DC_MSHRS - 1; m >= 0; m--) begin
      if (send_ready[m]) mshr = mshr_id_t'(m);
    end
  end

  always_comb begin
    any = 1'b1;
    if (wb_pending) begin
      source = REQUEST_WRITEBACK;
    end else if (|send_ready) begin
      source = REQUEST_MSHR;
    end else if (io_store_pending) begin
      source = REQUEST_IO_STORE;
    end else if (io_load_pending) begin
      source = REQUEST_IO_LOAD;
    end else begin
      source = REQUEST_PREFETCH;
      any = prefetch_pending;
    end
  end

  assign take = !req_valid && any;

  // an i/o store is naturally aligned, so its mask gives offset and size
  always_comb begin
    io_offset = '0;
    for (int b = 7; b >= 0; b--) begin
      if (io_store_mask[b]) io_offset = 3'(b);
    end
    case (io_store_mask)
      8'hff: io_size = SIZE_D;
      8'h0f, 8'hf0: io_size = SIZE_W;
      8'h03, 8'h0c, 8'h30, 8'hc0: io_size = SIZE_H;
      default: io_size = SIZE_B;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (take) begin
      req_valid <= 1'b1;
    end else if (req_ready) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      case (source)
        REQUEST_WRITEBACK: begin
          req_kind <= MEM_WRITE_LINE;
          req_addr <= {wb_line, 6'd0};
          req_id   <= WritebackReqId;
          req_size <= SIZE_D;
        end
        REQUEST_MSHR: begin
          req_kind <= MEM_READ_LINE;
          req_addr <= {mshr_line[mshr], 6'd0};
          req_id   <= mshr;
          req_size <= SIZE_D;
        end
        REQUEST_IO_STORE: begin
          req_kind <= MEM_WRITE_IO;
          req_addr <= {io_store_addr, io_offset};
          req_id   <= IoStoreReqId;
          req_size <= io_size;
        end
        REQUEST_PREFETCH: begin
          req_kind <= MEM_PREFETCH;
          req_addr <= {prefetch_line, 6'd0};
          req_id   <= PrefetchReqId;
          req_size <= SIZE_D;
        end
        default: begin
          req_kind <= MEM_READ_IO;
          req_addr <= io_load_addr;
          req_id   <= IoLoadReqId;
          req_size <= io_load_size;
        end
      endcase
    end
  end

  // the write-back buffer and the i/o store stay put until the l2 answers
  always_comb begin
    case (req_kind)
      MEM_WRITE_LINE: req_mask = '1;
      MEM_WRITE_IO: req_mask = LINE_BYTES'(io_store_mask) << {io_store_addr[5:3], 3'd0};
      default: req_mask = '0;
    endcase
  end

  // an i/o store's doubleword rides in the lowest one
  assign req_data = {
    wb_data[LINE_BYTES*8-1:XLEN], (req_kind == MEM_WRITE_LINE) ? wb_data[XLEN-1:0] : io_store_data
  };

endmodule
