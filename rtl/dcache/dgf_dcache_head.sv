module dgf_dcache_head
  import dgf_pkg::*;
  import dgf_dcache_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic walking,

    // page walkers
    dgf_ptw_if.dcache ptw,

    // atomics, lr/sc and i/o loads at the rob head
    input  logic      head_valid,
    output logic      head_ready,
    input  logic      head_io_load,
    input  amo_op_e   head_amo,
    input  logic      head_word,
    input  paddr_t    head_paddr,
    input  mem_size_e head_size,
    input  xlen_t     head_data,
    output logic      head_resp_valid,
    output xlen_t     head_resp_data,
    output logic      head_resp_error,
    output logic      head_resp_sc_fail,
    input  logic      clear_reservation,

    // issue into the pipe; the head goes first and the walker waits behind an atomic
    output logic       head_can_issue,
    output logic       ptw_can_issue,
    output word_addr_t head_issue_addr,
    output word_addr_t ptw_issue_addr,
    output logic       head_writes,
    output logic       ptw_writes,

    // what the pipe did with them
    input logic     issued_head,
    input logic     issued_ptw,
    input logic     replay_head,
    input logic     replay_ptw,
    input logic     wait_head,
    input logic     wait_ptw,
    input mshr_id_t wait_mshr,
    input logic     refill_valid,
    input mshr_id_t refill_mshr,
    input logic     refill_error,

    // stage 3: the word read, and the write each wants to make
    input  logic          done_head,
    input  logic          done_ptw,
    input  dc_set_t       s3_set,
    input  dc_way_t       s3_way,
    input  xlen_t         s3_word,
    output logic          head_write_ok,
    output logic          ptw_write_ok,
    output logic    [7:0] head_write_mask,
    output xlen_t         head_write_data,
    output xlen_t         ptw_write_data,

    // the reservation held from eviction, and evictions that end it
    output logic    hold_valid,
    output dc_set_t hold_set,
    output dc_way_t hold_way,
    input  logic    victim_taken,
    input  dc_set_t victim_set,
    input  dc_way_t victim_way,

    // i/o loads go to the l2 alone
    output logic      io_load_pending,
    output paddr_t    io_load_addr,
    output mem_size_e io_load_size,
    input  logic      io_load_taken,
    input  logic      io_load_done,
    input  logic      io_load_error,
    input  xlen_t     io_load_line_word
);

  // walker requests, one slot for each walker
  localparam int Walkers = 2;

  logic [Walkers-1:0] ptw_busy;
  logic [Walkers-1:0] ptw_waiting;
  mshr_id_t [Walkers-1:0] ptw_wait_mshr;
  word_addr_t [Walkers-1:0] ptw_addr;
  logic [Walkers-1:0] ptw_update;
  xlen_t [Walkers-1:0] ptw_expected;
  logic [Walkers-1:0][7:0] ptw_set_bits;
  logic [Walkers-1:0] ptw_ready_slot;
  logic [Walkers-1:0] ptw_refilled;
  logic [Walkers-1:0] ptw_failed;
  logic [Walkers-1:0] ptw_answer_pending;
  logic [Walkers-1:0] ptw_answer_error;
  logic ptw_data_pending;
  xlen_t ptw_data_q;
  logic ptw_in_pipe;
  logic ptw_pipe_slot;
  logic ptw_pick;
  logic ptw_last;
  logic ptw_answer_slot;

  // head request
  logic head_busy;
  logic head_issued;
  logic head_waiting;
  mshr_id_t head_wait_mshr;
  logic head_io;
  amo_op_e head_op;
  logic head_word_q;
  mem_size_e head_size_q;
  logic head_second;
  logic head_is_amo;
  xlen_t head_operand;
  xlen_t head_old_value;
  xlen_t head_store_value;
  xlen_t head_value;
  xlen_t lr_value;
  io_state_e io_load_state;
  logic head_refilled;
  logic head_failed;
  logic head_first_done;
  logic head_done;
  logic sc_success;

  // reservation
  logic reservation_valid;
  dc_set_t reservation_set;
  logic lr_evicted;
  dc_way_t reservation_way;
  logic [$clog2(ReservationHold+1)-1:0] hold_count;

  // atomic alu
  xlen_t amo_stored;
  logic amo_less;
  logic amo_less_q;
  logic amo_carry;
  logic amo_carry_q;

  // a walker sends its next read only after the answer to the last, so a free slot is
  // always its own
  assign ptw.req_ready = !walking && !(&ptw_busy);
  assign head_ready = !walking && !head_busy;
  assign head_is_amo = (head_op != AMO_LR) && (head_op != AMO_SC);
  assign head_can_issue = head_busy && !head_io && !head_issued && !head_waiting;
  assign ptw_can_issue = !ptw_in_pipe && (|ptw_ready_slot) && !(head_busy && !head_io);
  assign head_issue_addr = io_load_addr[PADDR_W-1:3];
  assign head_writes = (head_op == AMO_SC) || head_second;
  assign ptw_issue_addr = ptw_addr[ptw_pick];
  assign ptw_writes = ptw_update[ptw_pick];
  assign io_load_pending = (io_load_state == IO_PENDING) && head_busy;
  assign io_load_size = head_size_q;

  always_ff @(posedge clk) begin
    if (ptw.req_valid && ptw.req_ready) begin
      ptw_addr[ptw.req_id] <= ptw.req_paddr;
      ptw_update[ptw.req_id] <= ptw.req_update;
      ptw_expected[ptw.req_id] <= ptw.req_expected;
      ptw_set_bits[ptw.req_id] <= ptw.req_set_bits;
    end
    if (head_valid && head_ready) begin
      head_io <= head_io_load;
      head_op <= head_amo;
      head_word_q <= head_word;
      io_load_addr <= head_paddr;
      head_size_q <= head_size;
      head_operand <= head_word ? {{32{head_data[31]}}, head_data[31:0]} : head_data;
    end
  end

  // walker slots; one walker read at a time is in the pipe, and a waiting one is not
  always_comb begin
    for (int w = 0; w < Walkers; w++) begin
      ptw_ready_slot[w] = ptw_busy[w] && !ptw_waiting[w] && !ptw_answer_pending[w];
      ptw_refilled[w] = ptw_waiting[w] && refill_valid && (refill_mshr == ptw_wait_mshr[w]);
      ptw_failed[w] = ptw_refilled[w] && refill_error;
    end
  end

  assign ptw_pick = ptw_ready_slot[!ptw_last] ? !ptw_last : ptw_last;

  // the one answer with data goes before failures, so the data register is free by the
  // next walker read to finish
  assign ptw_answer_slot = ptw_data_pending ? ptw_pipe_slot : !ptw_answer_pending[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptw_busy <= '0;
      ptw_waiting <= '0;
      ptw_wait_mshr <= '0;
      ptw_answer_pending <= '0;
      ptw_answer_error <= '0;
      ptw_data_pending <= 1'b0;
      ptw_in_pipe <= 1'b0;
      ptw_pipe_slot <= 1'b0;
      ptw_last <= 1'b0;
    end else begin
      if (issued_ptw) begin
        ptw_in_pipe <= 1'b1;
        ptw_pipe_slot <= ptw_pick;
        ptw_last <= ptw_pick;
      end else if (replay_ptw) begin
        ptw_in_pipe <= 1'b0;
      end
      if (wait_ptw) begin
        ptw_waiting[ptw_pipe_slot]   <= 1'b1;
        ptw_wait_mshr[ptw_pipe_slot] <= wait_mshr;
      end
      for (int w = 0; w < Walkers; w++) begin
        if (ptw_refilled[w]) ptw_waiting[w] <= 1'b0;
        if (ptw_failed[w]) begin
          ptw_answer_pending[w] <= 1'b1;
          ptw_answer_error[w]   <= 1'b1;
        end
      end
      if (|ptw_answer_pending) begin
        ptw_busy[ptw_answer_slot] <= 1'b0;
        ptw_answer_pending[ptw_answer_slot] <= 1'b0;
        ptw_data_pending <= 1'b0;
      end
      // a walker may send its next read in the cycle its answer leaves
      if (ptw.req_valid && ptw.req_ready) ptw_busy[ptw.req_id] <= 1'b1;
      if (done_ptw) begin
        ptw_in_pipe <= 1'b0;
        ptw_data_pending <= 1'b1;
        ptw_answer_pending[ptw_pipe_slot] <= 1'b1;
        ptw_answer_error[ptw_pipe_slot] <= 1'b0;
      end
    end
  end

  // state of the head request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_busy <= 1'b0;
      head_issued <= 1'b0;
      head_waiting <= 1'b0;
      head_wait_mshr <= '0;
      head_second <= 1'b0;
      io_load_state <= IO_IDLE;
      head_resp_valid <= 1'b0;
    end else begin
      head_resp_valid <= 1'b0;

      if (head_valid && head_ready) begin
        head_busy <= 1'b1;
        io_load_state <= head_io_load ? IO_PENDING : IO_IDLE;
      end
      if (issued_head) head_issued <= 1'b1;
      else if (replay_head) head_issued <= 1'b0;
      if (wait_head) begin
        head_waiting   <= 1'b1;
        head_wait_mshr <= wait_mshr;
      end
      if (head_refilled) head_waiting <= 1'b0;
      if (head_failed) begin
        head_busy <= 1'b0;
        head_second <= 1'b0;
        head_resp_valid <= 1'b1;
      end
      if (head_first_done) begin
        head_issued <= 1'b0;
        head_second <= 1'b1;
      end else if (head_done) begin
        head_busy <= 1'b0;
        head_issued <= 1'b0;
        head_second <= 1'b0;
        head_resp_valid <= 1'b1;
      end
      if (io_load_done) begin
        head_busy <= 1'b0;
        io_load_state <= IO_IDLE;
        head_resp_valid <= 1'b1;
      end
      if (io_load_taken) io_load_state <= IO_SENT;
    end
  end

  // an amo reads and computes in a first pass and writes the held result in a second,
  // which keeps the alu off the array write path. the result settles two cycles after the
  // old word is held, and the second pass reaches stage 3 four cycles after the first
  dgf_dcache_amo amo (
      .op        (head_op),
      .old_value (head_old_value),
      .operand   (head_operand),
      .less_held (amo_less_q),
      .carry_held(amo_carry_q),
      .less      (amo_less),
      .carry     (amo_carry),
      .new_value (amo_stored)
  );

  always_ff @(posedge clk) begin
    amo_less_q <= amo_less;
    amo_carry_q <= amo_carry;
    head_store_value <= amo_stored;
  end

  always_comb begin
    if (!head_word_q) lr_value = s3_word;
    else if (io_load_addr[2]) lr_value = {{32{s3_word[63]}}, s3_word[63:32]};
    else lr_value = {{32{s3_word[31]}}, s3_word[31:0]};
  end

  // writes of stage 3
  // a word's operand is sign extended, and only its low half is stored
  assign head_value = head_second ? head_store_value : head_operand;
  // while the reservation stands its line cannot leave its way, so the set and way name it
  assign sc_success = reservation_valid && (reservation_set == s3_set) && (reservation_way == s3_way);
  assign head_write_ok = head_second || ((head_op == AMO_SC) && sc_success);
  assign head_write_mask = !head_word_q ? 8'hff : io_load_addr[2] ? 8'hf0 : 8'h0f;
  assign head_write_data = head_word_q ? {2{head_value[31:0]}} : head_value;
  assign ptw_write_ok = ptw_update[ptw_pipe_slot] && (s3_word == ptw_expected[ptw_pipe_slot]);
  assign ptw_write_data = {
    ptw_expected[ptw_pipe_slot][XLEN-1:8],
    ptw_expected[ptw_pipe_slot][7:0] | ptw_set_bits[ptw_pipe_slot]
  };

  // responses; their enables come from registered state only, and a response's fields are
  // read only in its valid cycle
  assign head_refilled = head_waiting && refill_valid && (refill_mshr == head_wait_mshr);
  assign head_failed = head_refilled && refill_error;
  assign head_first_done = done_head && head_is_amo && !head_second;
  assign head_done = done_head && !head_first_done;

  always_ff @(posedge clk) begin
    // a walker read's data leaves in the cycle after it completes, so the word loads every cycle
    ptw_data_q <= s3_word;
    if (head_first_done) begin
      head_old_value <= lr_value;
    end
    if (head_done) begin
      head_resp_data <= (head_op == AMO_SC) ? {63'd0, !sc_success} :
          head_second ? head_old_value : lr_value;
      head_resp_error <= 1'b0;
      head_resp_sc_fail <= (head_op == AMO_SC) && !sc_success;
    end else if (io_load_done) begin
      head_resp_data <= io_load_line_word >> {io_load_addr[2:0], 3'b000};
      head_resp_error <= io_load_error;
      head_resp_sc_fail <= 1'b0;
    end else begin
      head_resp_data <= '0;
      head_resp_error <= 1'b1;
      head_resp_sc_fail <= 1'b0;
    end
  end

  assign ptw.resp_valid = |ptw_answer_pending;
  assign ptw.resp_id = ptw_answer_slot;
  assign ptw.resp_data = ptw_answer_error[ptw_answer_slot] ? '0 : ptw_data_q;
  assign ptw.resp_error = ptw_answer_error[ptw_answer_slot];

  // reservation: set by lr, ended by sc, a trap and eviction of the line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reservation_valid <= 1'b0;
      reservation_set <= '0;
      reservation_way <= '0;
      hold_count <= '0;
    end else begin
      if (hold_count != '0) hold_count <= hold_count - 1'b1;
      if (done_head && (head_op == AMO_LR)) begin
        reservation_valid <= !lr_evicted;
        reservation_set <= s3_set;
        reservation_way <= s3_way;
        hold_count <= ($bits(hold_count))'(ReservationHold);
      end else if ((done_head && (head_op == AMO_SC)) || clear_reservation) begin
        reservation_valid <= 1'b0;
        hold_count <= '0;
      end else if (victim_taken && (victim_set == hold_set) && (victim_way == reservation_way)) begin
        reservation_valid <= 1'b0;
      end
    end
  end

  // a miss may pick the lr's way as its victim in the cycle the lr ends
  assign lr_evicted = victim_taken && (victim_set == s3_set) && (victim_way == s3_way);

  assign hold_valid = reservation_valid && (hold_count != '0);
  assign hold_set   = reservation_set;
  assign hold_way   = reservation_way;

endmodule
