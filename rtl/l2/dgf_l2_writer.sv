module dgf_l2_writer
  import dgf_pkg::*;
  import dgf_l2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic walking,

    // a dirty victim chosen this cycle, read from the banks in the next, its data after
    input logic                              evict,
    input logic                              evict_candidate,
    input l2_line_t                          evict_line,
    input logic     [WritebackSlotWidth-1:0] evict_slot,
    input logic     [      LINE_BYTES*8-1:0] line_data,

    // an uncached store taken by the pipe
    input logic                       io_write,
    input paddr_t                     io_addr,
    input mem_size_e                  io_size,
    input beat_t                      io_data,
    input logic      [AXI_STRB_W-1:0] io_strobes,

    output logic                          wb_busy,
    output logic     [WritebackSlots-1:0] slot_busy,
    output l2_line_t [WritebackSlots-1:0] slot_line,
    output logic                          uc_write_full,
    output logic                          uc_write_outstanding,

    output logic [  AXI_ID_W-1:0] awid,
    output logic [AXI_ADDR_W-1:0] awaddr,
    output logic [           7:0] awlen,
    output logic [           2:0] awsize,
    output logic [           3:0] awcache,
    output logic                  awvalid,
    input  logic                  awready,
    output logic [AXI_DATA_W-1:0] wdata,
    output logic [AXI_STRB_W-1:0] wstrb,
    output logic                  wlast,
    output logic                  wvalid,
    input  logic                  wready,
    input  logic [  AXI_ID_W-1:0] bid,
    input  logic [           1:0] bresp,
    input  logic                  bvalid,
    output logic                  bready,

    dgf_buserr_if.source buserr
);

  logic wb_full;
  logic wb_read;
  logic wb_capture;
  logic [WritebackSlotWidth-1:0] wb_slot;
  logic [WritebackSlotWidth-1:0] wb_capture_slot;
  logic [LINE_BYTES*8-1:0] wb_data;

  paddr_t uc_write_addr;
  mem_size_e uc_write_size;
  beat_t uc_write_data;
  logic [AXI_STRB_W-1:0] uc_write_strb;
  paddr_t uc_outstanding_addr;

  writer_state_e writer_state;
  logic aw_pending;
  logic [BeatWidth-1:0] w_beat;
  logic w_pending;
  logic writer_done;
  logic w_last;
  logic start_uncached;
  logic start_writeback;

  assign wb_busy = wb_full || wb_read || wb_capture;

  // write-back buffer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_full <= 1'b0;
      wb_read <= 1'b0;
      wb_capture <= 1'b0;
      slot_busy <= '0;
    end else begin
      wb_read <= evict;
      wb_capture <= wb_read;
      if (wb_capture) begin
        wb_full <= 1'b1;
      end else if (writer_done && (writer_state == WRITER_WRITEBACK)) begin
        wb_full <= 1'b0;
      end
      if (evict) begin
        slot_busy[evict_slot] <= 1'b1;
      end
      if (bvalid && bready && (bid != AXI_UNCACHED_ID)) begin
        slot_busy[bid[WritebackSlotWidth-1:0]] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    // a free slot takes the line of every lookup; only its busy bit says whether it holds it.
    // with every slot busy the pick falls on a busy one, whose line must stay for the match
    if (evict_candidate && !slot_busy[evict_slot]) begin
      slot_line[evict_slot] <= evict_line;
      wb_capture_slot <= evict_slot;
    end
    if (wb_capture) begin
      wb_data <= line_data;
      wb_slot <= wb_capture_slot;
    end
  end

  // uncached write slot; the next waits for the response of the one before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_write_full <= 1'b0;
    end else if (io_write) begin
      uc_write_full <= 1'b1;
    end else if (writer_done && (writer_state == WRITER_UNCACHED)) begin
      uc_write_full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (io_write) begin
      uc_write_addr <= io_addr;
      uc_write_size <= io_size;
      uc_write_data <= io_data;
      uc_write_strb <= io_strobes;
    end
  end

  // write channels, one transfer at a time
  assign start_uncached = (writer_state == WRITER_IDLE) && !walking && uc_write_full &&
      !uc_write_outstanding;
  assign start_writeback = (writer_state == WRITER_IDLE) && !walking && wb_full && !start_uncached;

  logic [AXI_ID_W-1:0] aw_id_q;
  paddr_t aw_addr_q;
  logic [7:0] aw_len_q;
  logic [2:0] aw_size_q;
  logic [3:0] aw_cache_q;

  assign w_last = (writer_state == WRITER_UNCACHED) || (w_beat == BeatWidth'(BEATS_PER_LINE - 1));
  assign writer_done = (writer_state != WRITER_IDLE) && (!aw_pending || awready) &&
      (!w_pending || (wready && w_last));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_state <= WRITER_IDLE;
      aw_pending <= 1'b0;
      w_pending <= 1'b0;
      w_beat <= '0;
      uc_write_outstanding <= 1'b0;
    end else begin
      case (writer_state)
        WRITER_IDLE:
        if (start_uncached) begin
          writer_state <= WRITER_UNCACHED;
          aw_pending <= 1'b1;
          w_pending <= 1'b1;
          w_beat <= '0;
          uc_write_outstanding <= 1'b1;
        end else if (start_writeback) begin
          writer_state <= WRITER_WRITEBACK;
          aw_pending <= 1'b1;
          w_pending <= 1'b1;
          w_beat <= '0;
        end
        default: begin
          if (aw_pending && awready) aw_pending <= 1'b0;
          if (w_pending && wready) begin
            if (w_last) w_pending <= 1'b0;
            else w_beat <= w_beat + 1'b1;
          end
          if (writer_done) writer_state <= WRITER_IDLE;
        end
      endcase
      if (bvalid && bready && (bid == AXI_UNCACHED_ID)) begin
        uc_write_outstanding <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_uncached) begin
      aw_id_q <= AXI_UNCACHED_ID;
      aw_addr_q <= uc_write_addr;
      aw_len_q <= '0;
      aw_size_q <= {1'b0, uc_write_size};
      aw_cache_q <= AxiCacheDevice;
      uc_outstanding_addr <= uc_write_addr;
    end else if (start_writeback) begin
      aw_id_q <= AXI_ID_W'(wb_slot);
      aw_addr_q <= {slot_line[wb_slot], 6'd0};
      aw_len_q <= AxiLineLength;
      aw_size_q <= AxiLineSize;
      aw_cache_q <= AxiCacheWriteBack;
    end
  end

  assign awvalid = aw_pending;
  assign awid = aw_id_q;
  assign awaddr = aw_addr_q;
  assign awlen = aw_len_q;
  assign awsize = aw_size_q;
  assign awcache = aw_cache_q;
  assign wvalid = w_pending;
  assign wdata = (writer_state == WRITER_UNCACHED) ? uc_write_data :
      wb_data[w_beat*AXI_DATA_W+:AXI_DATA_W];
  assign wstrb = (writer_state == WRITER_UNCACHED) ? uc_write_strb : '1;
  assign wlast = w_last;
  assign bready = !walking;

  // write responses that no instruction can take
  logic buserr_valid_q;
  logic [2:0] buserr_kind_q;
  paddr_t buserr_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buserr_valid_q <= 1'b0;
      buserr_kind_q  <= '0;
      buserr_addr_q  <= '0;
    end else begin
      buserr_valid_q <= bvalid && bready && (bresp != AXI_RESP_OKAY);
      if (bid == AXI_UNCACHED_ID) begin
        buserr_kind_q <= BUSERR_UNCACHED_STORE;
        buserr_addr_q <= uc_outstanding_addr;
      end else begin
        buserr_kind_q <= BUSERR_WRITEBACK;
        buserr_addr_q <= {slot_line[bid[WritebackSlotWidth-1:0]], 6'd0};
      end
    end
  end

  assign buserr.valid = buserr_valid_q;
  assign buserr.kind  = buserr_kind_q;
  assign buserr.addr  = buserr_addr_q;

endmodule
