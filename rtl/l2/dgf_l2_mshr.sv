module dgf_l2_mshr
  import dgf_pkg::*;
  import dgf_l2_pkg::*;
#(
    parameter int SET_W = 10
) (
    input logic clk,
    input logic rst_n,

    // the lookup, whose fields a free register takes
    input logic                   lookup,
    input l2_line_t               lookup_line,
    input l2_way_t                lookup_way,
    input logic                   lookup_port,
    input logic [L2_REQ_ID_W-1:0] lookup_id,
    input logic                   lookup_prefetch,
    input logic                   miss,

    // life of a fill
    input logic        sent,
    input l2_mshr_id_t sent_mshr,
    input logic        beat_valid,
    input l2_mshr_id_t beat_mshr,
    input logic        beat_error,
    input logic        fill_done,
    input l2_mshr_id_t fill_mshr,
    input logic [L2_MSHRS-1:0] release_mshr,

    output l2_mshr_state_e [L2_MSHRS-1:0]                  state,
    output l2_line_t       [L2_MSHRS-1:0]                  line,
    output l2_way_t        [L2_MSHRS-1:0]                  way,
    output logic           [L2_MSHRS-1:0]                  port,
    output logic           [L2_MSHRS-1:0][L2_REQ_ID_W-1:0] req_id,
    output logic           [L2_MSHRS-1:0]                  prefetch,
    output logic           [L2_MSHRS-1:0]                  error,
    output logic           [L2_MSHRS-1:0]                  send,
    output logic [L2_MSHRS-1:0][SET_W+L2WayWidth-1:0]      index,

    output logic             free_any,
    output logic             prefetch_room,
    output logic [BeatWidth-1:0] beat_number,
    output logic             beat_last,
    output logic             beat_line_error,
    output logic             miss_event
);

  logic [L2_MSHRS-1:0] busy;
  l2_mshr_id_t free_id;
  logic [L2_MSHRS-1:0][BeatWidth-1:0] beat;

  always_comb begin
    free_any = 1'b0;
    free_id  = '0;
    for (int m = L2_MSHRS - 1; m >= 0; m--) begin
      busy[m] = (state[m] != L2_MSHR_FREE);
      if (state[m] == L2_MSHR_FREE) begin
        free_any = 1'b1;
        free_id  = l2_mshr_id_t'(m);
      end
    end
  end

  // beats of one id arrive in order, so the beat count places each one
  assign beat_number = beat[beat_mshr];
  assign beat_last = (beat[beat_mshr] == BeatWidth'(BEATS_PER_LINE - 1));
  assign beat_line_error = error[beat_mshr] || beat_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '{default: L2_MSHR_FREE};
      miss_event <= 1'b0;
    end else begin
      miss_event <= miss;
      if (miss) begin
        state[free_id] <= L2_MSHR_SEND;
      end
      if (sent) begin
        state[sent_mshr] <= L2_MSHR_WAIT;
      end
      // only a failed fill goes through the pipe, to drop its tag and answer with the error
      if (beat_valid && beat_last) begin
        state[beat_mshr] <= beat_line_error ? L2_MSHR_FILLED : L2_MSHR_BUFFERED;
      end
      if (fill_done) begin
        state[fill_mshr] <= L2_MSHR_FREE;
      end
      for (int m = 0; m < L2_MSHRS; m++) begin
        if (release_mshr[m]) state[m] <= L2_MSHR_FREE;
      end
    end
  end

  // a free register takes the fields of every lookup; only its state says whether it holds them.
  // with none free the fields are left alone, because a held fill still reads its own
  always_ff @(posedge clk) begin
    if (lookup && free_any) begin
      line[free_id] <= lookup_line;
      way[free_id] <= lookup_way;
      port[free_id] <= lookup_port;
      req_id[free_id] <= lookup_id;
      prefetch[free_id] <= lookup_prefetch;
      error[free_id] <= 1'b0;
      beat[free_id] <= '0;
    end
    if (beat_valid) begin
      beat[beat_mshr]  <= beat[beat_mshr] + 1'b1;
      error[beat_mshr] <= error[beat_mshr] || beat_error;
    end
  end

  // a prefetch never takes the last few miss registers, which stay for demand
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefetch_room <= 1'b0;
    end else begin
      prefetch_room <= ($countones(busy) <= L2_MSHRS - L2PrefetchReserve);
    end
  end

  always_comb begin
    for (int m = 0; m < L2_MSHRS; m++) begin
      send[m]  = (state[m] == L2_MSHR_SEND);
      index[m] = {line[m][SET_W+LINE_OFFSET_W-1:LINE_OFFSET_W], way[m]};
    end
  end

endmodule
