module dgf_l2_fill
  import dgf_pkg::*;
  import dgf_l2_pkg::*;
#(
    parameter int INDEX_W = 13
) (
    input logic clk,
    input logic rst_n,

    // beats as they arrive
    input logic                        beat_valid,
    input l2_mshr_id_t                 beat_mshr,
    input logic        [BeatWidth-1:0] beat_number,
    input beat_t                       beat_data,
    input logic                        beat_answer,
    input logic                        line_done,
    input logic                        line_failed,

    // the miss registers' places and requesters
    input logic [L2_MSHRS-1:0][    INDEX_W-1:0] mshr_index,
    input logic [L2_MSHRS-1:0]                  mshr_port,
    input logic [L2_MSHRS-1:0][L2_REQ_ID_W-1:0] mshr_req_id,

    // pipe state seen by the sequencer
    input logic               banks_busy,
    input logic               pipe_idle,
    input logic               writes_first,
    input logic [L2Ports-1:0] answer_allowed,
    input logic [L2Ports-1:0] bypass_allowed,

    // a write-back replaced the buffered line
    input logic        cancel_valid,
    input l2_mshr_id_t cancel_mshr,

    output logic [L2_MSHRS-1:0] answered,
    output logic [L2_MSHRS-1:0] release_mshr,
    output logic                start_valid,
    output logic                start_port,
    output logic                bypass_start,
    output logic                bypass_port,
    output logic                job_active,
    output logic                job_port,
    output logic [BeatWidth-1:0] job_beat,
    output logic                hold_pipe,

    output logic                  bank_write,
    output logic  [BeatWidth-1:0] bank_write_beat,
    output logic  [  INDEX_W-1:0] bank_write_index,
    output beat_t                 bank_write_data,

    output logic                    answer_valid,
    output logic                    answer_port,
    output logic [ L2_REQ_ID_W-1:0] answer_id,
    output logic [LINE_BYTES*8-1:0] answer_data
);

  localparam int SlotWidth = L2MshrWidth + BeatWidth;

  // answer and write jobs
  l2_mshr_id_t job_mshr;
  logic [L2_REQ_ID_W-1:0] job_id;
  logic job_last;
  logic stuck;

  // per miss register: held in the buffer, beats not yet in the banks, answer owed
  logic [L2_MSHRS-1:0] held;
  logic [L2_MSHRS-1:0][BEATS_PER_LINE-1:0] unwritten;
  logic [L2_MSHRS-1:0] owed;

  // beat store, one place per beat of every miss register
  logic read_en;
  logic [SlotWidth-1:0] read_slot;
  beat_t read_data;

  dgf_ram_1r1w #(
      .DEPTH(L2_MSHRS * BEATS_PER_LINE),
      .WIDTH(AXI_DATA_W)
  ) beat_ram (
      .clk       (clk),
      .read_en   (read_en),
      .read_addr (read_slot),
      .read_data (read_data),
      .write_en  (beat_valid),
      .write_addr({beat_mshr, beat_number}),
      .write_data(beat_data)
  );

  // the line that arrives with its beats in order, which the assembler answers two cycles
  // after its last beat. the answer is decided from registers in the cycle between, which
  // keeps the r channel's id off the decision
  logic assembling;
  l2_mshr_id_t assembly_mshr;
  beat_t [BEATS_PER_LINE-2:0] arrived;
  beat_t last_beat_q;
  logic candidate_q;
  l2_mshr_id_t candidate_mshr_q;
  logic bypass_valid_q;
  logic bypass_port_q;
  logic [L2_REQ_ID_W-1:0] bypass_id_q;
  logic adopt;

  assign bypass_port = mshr_port[candidate_mshr_q];
  assign bypass_start = candidate_q && bypass_allowed[bypass_port] && !job_last &&
      !(job_active && (job_port == bypass_port));
  // the assembled beats stay until the answer has read them
  assign adopt = beat_valid && (beat_number == '0) && beat_answer && !assembling && !candidate_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      assembling <= 1'b0;
      candidate_q <= 1'b0;
      bypass_valid_q <= 1'b0;
    end else begin
      candidate_q <= line_done && assembling && (beat_mshr == assembly_mshr);
      bypass_valid_q <= bypass_start;
      if (adopt) begin
        assembling <= 1'b1;
      end else if (beat_valid && assembling && (beat_mshr == assembly_mshr) &&
                   (beat_number == BeatWidth'(BEATS_PER_LINE - 1))) begin
        assembling <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adopt) begin
      assembly_mshr <= beat_mshr;
    end
    if (beat_valid && (beat_number != BeatWidth'(BEATS_PER_LINE - 1)) &&
        ((beat_number == '0) ? adopt : (assembling && (beat_mshr == assembly_mshr)))) begin
      arrived[beat_number] <= beat_data;
    end
    if (line_done && assembling && (beat_mshr == assembly_mshr)) begin
      last_beat_q <= beat_data;
      candidate_mshr_q <= beat_mshr;
    end
    if (bypass_start) begin
      bypass_port_q <= bypass_port;
      bypass_id_q   <= mshr_req_id[candidate_mshr_q];
    end
  end

  // lines owed an answer, oldest first. a line joins a cycle after its last beat, unless the
  // assembler answers it
  logic push_q;
  l2_mshr_id_t push_mshr_q;
  logic queue_valid;
  l2_mshr_id_t queue_mshr;
  logic queue_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_push_ready;
  logic [$clog2(L2_MSHRS+1)-1:0] queue_count;
  logic queue_full;
  logic queue_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  dgf_fifo #(
      .DEPTH(L2_MSHRS),
      .WIDTH(L2MshrWidth)
  ) line_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_q && !bypass_start),
      .push_ready(queue_push_ready),
      .push_data (push_mshr_q),
      .pop_valid (queue_valid),
      .pop_ready (queue_pop),
      .pop_data  (queue_mshr),
      .count     (queue_count),
      .full      (queue_full),
      .empty     (queue_empty)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= line_done && beat_answer;
    end
  end

  always_ff @(posedge clk) begin
    if (line_done) push_mshr_q <= beat_mshr;
  end

  // a job reads the four beats in consecutive cycles and answers after the last

  assign job_last = job_active && (job_beat == BeatWidth'(BEATS_PER_LINE - 1));
  assign start_port = mshr_port[queue_mshr];
  assign queue_pop = queue_valid && (!job_active || job_last) && !(writes_first && stuck) &&
      answer_allowed[start_port] && !(bypass_start && (bypass_port == start_port));
  assign start_valid = queue_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      job_beat   <= '0;
    end else if (queue_pop) begin
      job_active <= 1'b1;
      job_beat   <= '0;
    end else if (job_active) begin
      job_active <= !job_last;
      job_beat   <= job_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      job_mshr <= queue_mshr;
      job_port <= start_port;
      job_id   <= mshr_req_id[queue_mshr];
    end
  end

  // beats that missed their bank are read one at a time whenever no job reads. while a line
  // that is answered but not written holds a miss register that a miss needs, the pipe does
  // not start in the cycle of the read, so the banks are free when the beat reaches them
  logic [L2_MSHRS-1:0] write_pending;
  logic write_any;
  l2_mshr_id_t write_mshr;
  logic [BeatWidth-1:0] write_beat;
  logic write_read;

  always_comb begin
    write_any  = 1'b0;
    write_mshr = '0;
    for (int m = L2_MSHRS - 1; m >= 0; m--) begin
      write_pending[m] = held[m] && (|unwritten[m]);
      if (write_pending[m]) begin
        write_any  = 1'b1;
        write_mshr = l2_mshr_id_t'(m);
      end
    end
    write_beat = '0;
    for (int b = BEATS_PER_LINE - 1; b >= 0; b--) begin
      if (unwritten[write_mshr][b]) write_beat = BeatWidth'(b);
    end
  end

  // a line that is answered but not written keeps its miss register from a new miss
  assign stuck = |(held & ~owed & write_pending);
  assign write_read = write_any && !job_active;
  assign hold_pipe = write_read && writes_first && stuck && pipe_idle;
  assign read_en = job_active || write_read;
  assign read_slot = job_active ? {job_mshr, job_beat} : {write_mshr, write_beat};

  // the read data, a cycle later
  logic read_valid_q;
  logic read_job_q;
  l2_mshr_id_t read_mshr_q;
  logic [BeatWidth-1:0] read_beat_q;
  logic read_last_q;
  beat_t [BEATS_PER_LINE-2:0] assembled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_job_q   <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      read_valid_q <= read_en;
      read_job_q   <= job_active;
      read_last_q  <= job_last;
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) begin
      read_mshr_q <= job_active ? job_mshr : write_mshr;
      read_beat_q <= job_active ? job_beat : write_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q && read_job_q && !read_last_q) begin
      assembled[read_beat_q] <= read_data;
    end
  end

  // bank write stage: an arriving beat first, else a beat read from the store. the write is
  // granted as the beat enters the stage and lands in the next cycle, so the bank port can take
  // its address and enable from registers. a beat is granted only while still owed to the banks,
  // because a write-back may have replaced the line
  logic stage_valid;
  l2_mshr_id_t stage_mshr;
  logic [BeatWidth-1:0] stage_beat;
  logic stage_owed;

  assign stage_valid = beat_valid || read_valid_q;
  assign stage_mshr = beat_valid ? beat_mshr : read_mshr_q;
  assign stage_beat = beat_valid ? beat_number : read_beat_q;
  // an arriving beat is owed unless its line failed, since a write-back can only replace a line
  // that has all its beats. this keeps the r channel's id off the search of the owed beats
  assign stage_owed = beat_valid ? !line_failed :
      (unwritten[read_mshr_q][read_beat_q] && !(cancel_valid && (cancel_mshr == read_mshr_q)));

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      bank_write_data <= beat_data;
    end else if (read_valid_q) begin
      bank_write_data <= read_data;
    end
  end

  assign bank_write = stage_valid && !banks_busy && stage_owed;
  assign bank_write_beat = stage_beat;
  assign bank_write_index = mshr_index[stage_mshr];

  logic [L2_REQ_ID_W-1:0] answer_id_q;
  logic answer_port_q;

  always_ff @(posedge clk) begin
    if (job_last) begin
      answer_id_q   <= job_id;
      answer_port_q <= job_port;
    end
  end

  // a job never answers in the cycle after a bypass is started
  assign answer_valid = bypass_valid_q || (read_valid_q && read_last_q);
  assign answer_port = bypass_valid_q ? bypass_port_q : answer_port_q;
  assign answer_id = bypass_valid_q ? bypass_id_q : answer_id_q;
  assign answer_data = bypass_valid_q ? {last_beat_q, arrived} : {read_data, assembled};

  // held lines leave once answered and written
  always_comb begin
    for (int m = 0; m < L2_MSHRS; m++) begin
      release_mshr[m] = held[m] && !owed[m] && !(|unwritten[m]);
    end
  end

  assign answered = ~owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      unwritten <= '0;
      owed <= '0;
    end else begin
      for (int m = 0; m < L2_MSHRS; m++) begin
        if (release_mshr[m]) held[m] <= 1'b0;
      end
      if (beat_valid && (beat_number == '0)) begin
        unwritten[beat_mshr] <= '1;
      end
      if (bank_write) begin
        unwritten[stage_mshr][stage_beat] <= 1'b0;
      end
      if (read_valid_q && read_last_q) begin
        owed[read_mshr_q] <= 1'b0;
      end
      if (bypass_start) begin
        owed[candidate_mshr_q] <= 1'b0;
      end
      if (cancel_valid) begin
        unwritten[cancel_mshr] <= '0;
      end
      if (line_done) begin
        held[beat_mshr] <= 1'b1;
        owed[beat_mshr] <= beat_answer;
      end
      if (line_failed) begin
        unwritten[beat_mshr] <= '0;
      end
    end
  end

endmodule
