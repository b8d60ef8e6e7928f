module dgf_l2
  import dgf_pkg::*;
  import dgf_l2_pkg::*;
#(
    parameter int SETS = 1024
) (
    input logic                clk,
    input logic                rst_n,
          dgf_mem_if.l2        icache,
          dgf_mem_if.l2        dcache,
          dgf_axi_if.master    axi,
          dgf_buserr_if.source buserr,
          dgf_event_if.l2      events
);

  localparam int SetWidth = $clog2(SETS);
  localparam int IndexWidth = SetWidth + L2WayWidth;

  typedef logic [SetWidth-1:0] set_t;

  // requester ports, icache first
  logic [L2Ports-1:0] port_valid;
  mem_kind_e [L2Ports-1:0] port_kind;
  paddr_t [L2Ports-1:0] port_addr;
  logic [L2Ports-1:0][L2_REQ_ID_W-1:0] port_id;
  mem_size_e [L2Ports-1:0] port_size;
  logic [L2Ports-1:0] port_ready;

  assign port_valid = {dcache.req_valid, icache.req_valid};
  assign port_kind = {dcache.req_kind, icache.req_kind};
  assign port_addr = {dcache.req_addr, icache.req_addr};
  assign port_id = {dcache.req_id, icache.req_id};
  assign port_size = {dcache.req_size, icache.req_size};
  assign icache.req_ready = port_ready[0];
  assign dcache.req_ready = port_ready[1];

  // reset walk clears every tag before the first request
  logic walking;
  set_t walk_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walking  <= 1'b1;
      walk_set <= '0;
    end else if (walking) begin
      walk_set <= walk_set + 1'b1;
      if (walk_set == set_t'(SETS - 1)) walking <= 1'b0;
    end
  end

  // miss registers
  l2_mshr_state_e [L2_MSHRS-1:0] mshr_state;
  l2_line_t [L2_MSHRS-1:0] mshr_line;
  l2_way_t [L2_MSHRS-1:0] mshr_way;
  logic [L2_MSHRS-1:0] mshr_port;
  logic [L2_MSHRS-1:0][L2_REQ_ID_W-1:0] mshr_req_id;
  logic [L2_MSHRS-1:0] mshr_prefetch;
  logic [L2_MSHRS-1:0] mshr_error;
  logic [L2_MSHRS-1:0] mshr_send;
  logic [L2_MSHRS-1:0][IndexWidth-1:0] mshr_index;
  logic mshr_free_any;
  logic prefetch_room;

  // axi write-backs in flight, one id each
  logic [WritebackSlots-1:0] slot_busy;
  l2_line_t [WritebackSlots-1:0] slot_line;
  logic wb_busy;
  logic uc_write_full;
  logic uc_write_outstanding;

  // uncached read
  logic uc_read_busy;
  logic uc_read_port;
  logic [L2_REQ_ID_W-1:0] uc_read_id;
  logic uc_response_go;
  logic ar_take;
  logic ar_take_uncached;
  l2_mshr_id_t ar_mshr;

  // lookup
  logic lookup;
  logic lookup_port;
  paddr_t lookup_addr;
  logic [L2_REQ_ID_W-1:0] lookup_id;
  mem_size_e lookup_size;
  logic lookup_prefetch;
  l2_way_t victim_way;
  logic read_miss;
  logic do_fill;
  l2_mshr_id_t fill_mshr;
  logic io_read;
  logic io_write;
  logic evict;
  l2_line_t evict_line;
  logic [WritebackSlotWidth-1:0] evict_slot;
  logic [L2Ports-1:0] lookup_line_port;
  logic respond;
  logic respond_port;
  mem_kind_e respond_kind;
  logic [L2_REQ_ID_W-1:0] respond_id;
  logic respond_error;
  logic pipe_idle;
  logic writes_first;
  logic bank_pipe_valid;
  logic bank_pipe_write;
  logic [IndexWidth-1:0] bank_pipe_index;

  // responses under way
  logic [L2Ports-1:0] gap_ok;
  logic hold_valid;
  logic hold_port;
  mem_kind_e hold_kind;

  // banks
  logic banks_busy;
  logic [LINE_BYTES*8-1:0] bank_rdata;

  // fill buffer
  logic [L2_MSHRS-1:0] buffer_answered;
  logic [L2_MSHRS-1:0] buffer_release;
  logic buffer_start;
  logic buffer_start_port;
  logic buffer_bypass;
  logic buffer_bypass_port;
  logic [L2Ports-1:0] buffer_bypass_allowed;
  logic buffer_job_active;
  logic buffer_job_port;
  logic [BeatWidth-1:0] buffer_job_beat;
  logic buffer_hold_pipe;
  logic [L2Ports-1:0] buffer_answer_allowed;
  logic buffer_bank_write;
  logic [BeatWidth-1:0] buffer_bank_beat;
  logic [IndexWidth-1:0] buffer_bank_index;
  beat_t buffer_bank_data;
  logic buffer_answer_valid;
  logic buffer_answer_port;
  logic [L2_REQ_ID_W-1:0] buffer_answer_id;
  logic [LINE_BYTES*8-1:0] buffer_answer_data;
  logic buffer_cancel;
  l2_mshr_id_t buffered_mshr;

  // read beats
  l2_mshr_id_t arrive_mshr;
  logic arrive;
  logic arrive_uncached;
  logic arrive_fill;
  logic [BeatWidth-1:0] arrive_beat;
  logic arrive_last;
  logic arrive_line_error;
  logic uc_beat_valid;
  beat_t uc_beat_data;
  logic uc_beat_error;

  assign arrive_mshr = axi.rid[L2MshrWidth-1:0];
  assign arrive = axi.rvalid && axi.rready;
  assign arrive_uncached = (axi.rid == AXI_UNCACHED_ID);
  assign arrive_fill = arrive && !arrive_uncached;

  dgf_l2_pipe #(
      .SETS(SETS)
  ) pipe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .walking             (walking),
      .walk_set            (walk_set),
      .port_valid          (port_valid),
      .port_kind           (port_kind),
      .port_addr           (port_addr),
      .port_id             (port_id),
      .port_size           (port_size),
      .port_ready          (port_ready),
      .mshr_state          (mshr_state),
      .mshr_line           (mshr_line),
      .mshr_way            (mshr_way),
      .mshr_port           (mshr_port),
      .mshr_req_id         (mshr_req_id),
      .mshr_prefetch       (mshr_prefetch),
      .mshr_error          (mshr_error),
      .mshr_free_any       (mshr_free_any),
      .prefetch_room       (prefetch_room),
      .wb_busy             (wb_busy),
      .slot_busy           (slot_busy),
      .slot_line           (slot_line),
      .uc_read_busy        (uc_read_busy),
      .uc_write_full       (uc_write_full),
      .uc_write_outstanding(uc_write_outstanding),
      .buffer_answered     (buffer_answered),
      .buffer_release      (buffer_release),
      .buffer_job_beat     (buffer_job_beat),
      .buffer_hold_pipe    (buffer_hold_pipe),
      .buffer_job_active   (buffer_job_active),
      .buffer_job_port     (buffer_job_port),
      .buffer_answer_valid (buffer_answer_valid),
      .buffer_answer_port  (buffer_answer_port),
      .gap_ok              (gap_ok),
      .hold_valid          (hold_valid),
      .hold_port           (hold_port),
      .hold_kind           (hold_kind),
      .lookup              (lookup),
      .lookup_port         (lookup_port),
      .lookup_addr         (lookup_addr),
      .lookup_id           (lookup_id),
      .lookup_size         (lookup_size),
      .lookup_prefetch     (lookup_prefetch),
      .victim_way          (victim_way),
      .read_miss           (read_miss),
      .do_fill             (do_fill),
      .fill_mshr           (fill_mshr),
      .io_read             (io_read),
      .io_write            (io_write),
      .evict               (evict),
      .evict_line          (evict_line),
      .evict_slot          (evict_slot),
      .lookup_line_port    (lookup_line_port),
      .respond             (respond),
      .respond_port        (respond_port),
      .respond_kind        (respond_kind),
      .respond_id          (respond_id),
      .respond_error       (respond_error),
      .pipe_idle           (pipe_idle),
      .writes_first        (writes_first),
      .buffer_cancel       (buffer_cancel),
      .buffered_mshr       (buffered_mshr),
      .bank_valid          (bank_pipe_valid),
      .bank_write          (bank_pipe_write),
      .bank_index          (bank_pipe_index)
  );

  dgf_l2_mshr #(
      .SET_W(SetWidth)
  ) mshr (
      .clk            (clk),
      .rst_n          (rst_n),
      .lookup         (lookup),
      .lookup_line    (lookup_addr[PADDR_W-1:LINE_OFFSET_W]),
      .lookup_way     (victim_way),
      .lookup_port    (lookup_port),
      .lookup_id      (lookup_id),
      .lookup_prefetch(lookup_prefetch),
      .miss           (read_miss),
      .sent           (ar_take && !ar_take_uncached),
      .sent_mshr      (ar_mshr),
      .beat_valid     (arrive_fill),
      .beat_mshr      (arrive_mshr),
      .beat_error     (axi.rresp != AXI_RESP_OKAY),
      .fill_done      (do_fill),
      .fill_mshr      (fill_mshr),
      .release_mshr   (buffer_release),
      .state          (mshr_state),
      .line           (mshr_line),
      .way            (mshr_way),
      .port           (mshr_port),
      .req_id         (mshr_req_id),
      .prefetch       (mshr_prefetch),
      .error          (mshr_error),
      .send           (mshr_send),
      .index          (mshr_index),
      .free_any       (mshr_free_any),
      .prefetch_room  (prefetch_room),
      .beat_number    (arrive_beat),
      .beat_last      (arrive_last),
      .beat_line_error(arrive_line_error),
      .miss_event     (events.l2_miss)
  );

  dgf_l2_banks #(
      .INDEX_W(IndexWidth)
  ) banks (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe_valid  (bank_pipe_valid),
      .pipe_write  (bank_pipe_write),
      .pipe_index  (bank_pipe_index),
      .pipe_data   (dcache.req_data),
      .buffer_write(buffer_bank_write),
      .buffer_beat (buffer_bank_beat),
      .buffer_index(buffer_bank_index),
      .buffer_data (buffer_bank_data),
      .busy        (banks_busy),
      .rdata       (bank_rdata)
  );

  dgf_l2_fill #(
      .INDEX_W(IndexWidth)
  ) fill_buffer (
      .clk             (clk),
      .rst_n           (rst_n),
      .beat_valid      (arrive_fill),
      .beat_mshr       (arrive_mshr),
      .beat_number     (arrive_beat),
      .beat_data       (axi.rdata),
      .beat_answer     (!mshr_prefetch[arrive_mshr]),
      .line_done       (arrive_fill && arrive_last && !arrive_line_error),
      .line_failed     (arrive_fill && arrive_last && arrive_line_error),
      .mshr_index      (mshr_index),
      .mshr_port       (mshr_port),
      .mshr_req_id     (mshr_req_id),
      .banks_busy      (banks_busy),
      .pipe_idle       (pipe_idle),
      .writes_first    (writes_first),
      .answer_allowed  (buffer_answer_allowed),
      .bypass_allowed  (buffer_bypass_allowed),
      .cancel_valid    (buffer_cancel),
      .cancel_mshr     (buffered_mshr),
      .answered        (buffer_answered),
      .release_mshr    (buffer_release),
      .start_valid     (buffer_start),
      .start_port      (buffer_start_port),
      .bypass_start    (buffer_bypass),
      .bypass_port     (buffer_bypass_port),
      .job_active      (buffer_job_active),
      .job_port        (buffer_job_port),
      .job_beat        (buffer_job_beat),
      .hold_pipe       (buffer_hold_pipe),
      .bank_write      (buffer_bank_write),
      .bank_write_beat (buffer_bank_beat),
      .bank_write_index(buffer_bank_index),
      .bank_write_data (buffer_bank_data),
      .answer_valid    (buffer_answer_valid),
      .answer_port     (buffer_answer_port),
      .answer_id       (buffer_answer_id),
      .answer_data     (buffer_answer_data)
  );

  // an uncached beat waits here for its requester's response cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uc_beat_valid <= 1'b0;
    end else if (arrive && arrive_uncached) begin
      uc_beat_valid <= 1'b1;
    end else if (uc_response_go) begin
      uc_beat_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive && arrive_uncached) begin
      uc_beat_data  <= axi.rdata;
      uc_beat_error <= (axi.rresp != AXI_RESP_OKAY);
    end
  end

  assign axi.rready = !walking && !uc_beat_valid;

  // responses
  logic [L2Ports-1:0] out_valid;
  mem_kind_e [L2Ports-1:0] out_kind;
  logic [L2Ports-1:0][L2_REQ_ID_W-1:0] out_id;
  logic [L2Ports-1:0] out_error;
  logic [L2Ports-1:0][LINE_BYTES*8-1:0] out_data;

  dgf_l2_respond respond_stage (
      .clk                (clk),
      .rst_n              (rst_n),
      .walking            (walking),
      .respond            (respond),
      .respond_port       (respond_port),
      .respond_kind       (respond_kind),
      .respond_id         (respond_id),
      .respond_error      (respond_error),
      .lookup_line_port   (lookup_line_port),
      .bank_data          (bank_rdata),
      .buffer_start       (buffer_start),
      .buffer_start_port  (buffer_start_port),
      .buffer_bypass      (buffer_bypass),
      .buffer_bypass_port (buffer_bypass_port),
      .buffer_answer_valid(buffer_answer_valid),
      .buffer_answer_port (buffer_answer_port),
      .buffer_answer_id   (buffer_answer_id),
      .buffer_answer_data (buffer_answer_data),
      .uc_beat_valid      (uc_beat_valid),
      .uc_beat_data       (uc_beat_data),
      .uc_beat_error      (uc_beat_error),
      .uc_read_port       (uc_read_port),
      .uc_read_id         (uc_read_id),
      .gap_ok             (gap_ok),
      .hold_valid         (hold_valid),
      .hold_port          (hold_port),
      .hold_kind          (hold_kind),
      .answer_allowed     (buffer_answer_allowed),
      .bypass_allowed     (buffer_bypass_allowed),
      .uc_response_go     (uc_response_go),
      .out_valid          (out_valid),
      .out_kind           (out_kind),
      .out_id             (out_id),
      .out_error          (out_error),
      .out_data           (out_data)
  );

  assign icache.resp_valid = out_valid[0];
  assign icache.resp_kind = out_kind[0];
  assign icache.resp_id = out_id[0];
  assign icache.resp_error = out_error[0];
  assign icache.resp_data = out_data[0];
  assign dcache.resp_valid = out_valid[1];
  assign dcache.resp_kind = out_kind[1];
  assign dcache.resp_id = out_id[1];
  assign dcache.resp_error = out_error[1];
  assign dcache.resp_data = out_data[1];

  // read addresses and the uncached read
  dgf_l2_reader reader (
      .clk             (clk),
      .rst_n           (rst_n),
      .walking         (walking),
      .mshr_send       (mshr_send),
      .mshr_line       (mshr_line),
      .io_read         (io_read),
      .io_port         (lookup_port),
      .io_id           (lookup_id),
      .io_addr         (lookup_addr),
      .io_size         (lookup_size),
      .uc_response_go  (uc_response_go),
      .ar_take         (ar_take),
      .ar_take_uncached(ar_take_uncached),
      .ar_mshr         (ar_mshr),
      .uc_read_busy    (uc_read_busy),
      .uc_read_port    (uc_read_port),
      .uc_read_id      (uc_read_id),
      .arvalid         (axi.arvalid),
      .arready         (axi.arready),
      .arid            (axi.arid),
      .araddr          (axi.araddr),
      .arlen           (axi.arlen),
      .arsize          (axi.arsize),
      .arcache         (axi.arcache)
  );

  assign axi.arburst = AXI_BURST_INCR;
  assign axi.arlock  = 1'b0;
  assign axi.arprot  = AxiProt;

  // axi writes and their responses
  logic [BeatWidth-1:0] uc_lane;

  assign uc_lane = lookup_addr[LINE_OFFSET_W-1:4];

  dgf_l2_writer writer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .walking             (walking),
      .evict               (evict),
      .evict_candidate     (lookup),
      .evict_line          (evict_line),
      .evict_slot          (evict_slot),
      .line_data           (bank_rdata),
      .io_write            (io_write),
      .io_addr             (lookup_addr),
      .io_size             (lookup_size),
      .io_data             ({(AXI_DATA_W / XLEN) {dcache.req_data[XLEN-1:0]}}),
      .io_strobes          (dcache.req_mask[uc_lane*AXI_STRB_W+:AXI_STRB_W]),
      .wb_busy             (wb_busy),
      .slot_busy           (slot_busy),
      .slot_line           (slot_line),
      .uc_write_full       (uc_write_full),
      .uc_write_outstanding(uc_write_outstanding),
      .awid                (axi.awid),
      .awaddr              (axi.awaddr),
      .awlen               (axi.awlen),
      .awsize              (axi.awsize),
      .awcache             (axi.awcache),
      .awvalid             (axi.awvalid),
      .awready             (axi.awready),
      .wdata               (axi.wdata),
      .wstrb               (axi.wstrb),
      .wlast               (axi.wlast),
      .wvalid              (axi.wvalid),
      .wready              (axi.wready),
      .bid                 (axi.bid),
      .bresp               (axi.bresp),
      .bvalid              (axi.bvalid),
      .bready              (axi.bready),
      .buserr              (buserr)
  );

  assign axi.awburst = AXI_BURST_INCR;
  assign axi.awlock  = 1'b0;
  assign axi.awprot  = AxiProt;

endmodule
