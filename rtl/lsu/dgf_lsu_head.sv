module dgf_lsu_head
  import dgf_pkg::*;
  import dgf_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // io loads and lr from the load pipe
    input  head_start_t                start,
    output logic                       idle,
    output logic                       answer,
    output logic                       answer_error,
    output logic        [LQ_IDX_W-1:0] answer_lq,
    output xlen_t                      answer_value,
    input  logic                       consumed,

    // sc and amos from the store queue
    input  sq_atomic_t atomic,
    output logic       atomic_start,
    output logic       atomic_pass,
    input  logic       atomic_take,
    output rob_id_t    atomic_rob,
    output preg_t      atomic_pdst,
    output logic       atomic_pdst_valid,
    output logic       atomic_word,
    output xlen_t      atomic_tval,
    output logic       atomic_sc_fail,
    output xlen_t      atomic_value,

    // interrupts wait while a side effect is out
    input  logic dirty_start,
    input  logic commit_first,
    output logic side_effect,

    // d-cache head port
    output logic      dc_valid,
    input  logic      dc_ready,
    output logic      dc_io_load,
    output amo_op_e   dc_amo,
    output logic      dc_word,
    output paddr_t    dc_paddr,
    output mem_size_e dc_size,
    output xlen_t     dc_data,
    input  logic      dc_resp_valid,
    input  logic      dc_resp_error,
    input  logic      dc_resp_sc_fail,
    input  xlen_t     dc_resp_data
);

  typedef enum logic [1:0] {
    HEAD_IDLE = 2'd0,
    HEAD_REQUEST = 2'd1,
    HEAD_WAIT = 2'd2,
    HEAD_DONE = 2'd3
  } head_state_e;

  head_state_e head_state;
  logic head_from_sq;
  logic head_discard;
  logic head_announced;
  paddr_t head_paddr;
  mem_size_e head_size;
  amo_op_e head_amo;
  logic head_io;
  xlen_t head_operand;

  assign idle = (head_state == HEAD_IDLE);
  assign atomic_start = atomic.valid && idle && !start.valid && !flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_state     <= HEAD_IDLE;
      head_discard   <= 1'b0;
      head_announced <= 1'b0;
    end else begin
      unique case (head_state)
        HEAD_IDLE: begin
          head_discard   <= 1'b0;
          head_announced <= 1'b0;
          if (start.valid || atomic_start) head_state <= HEAD_REQUEST;
        end
        HEAD_REQUEST: begin
          if (dc_ready) head_state <= HEAD_WAIT;
          if (flush) head_discard <= 1'b1;
        end
        HEAD_WAIT: begin
          if (dc_resp_valid) begin
            head_state <= (head_discard || flush) ? HEAD_IDLE : HEAD_DONE;
          end else if (flush) begin
            head_discard <= 1'b1;
          end
        end
        default: begin
          if (atomic_take) head_announced <= 1'b1;
          if (consumed || flush) head_state <= HEAD_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (idle && start.valid) begin
      head_from_sq      <= 1'b0;
      answer_lq         <= start.lq;
      head_paddr        <= start.paddr;
      head_size         <= start.size;
      head_amo          <= AMO_LR;
      head_io           <= !start.lr;
      head_operand      <= '0;
      atomic_pdst_valid <= 1'b0;
    end else if (atomic_start) begin
      head_from_sq      <= 1'b1;
      head_paddr        <= atomic.paddr;
      head_size         <= atomic.size;
      head_amo          <= atomic.amo;
      head_io           <= 1'b0;
      head_operand      <= atomic.data;
      atomic_rob        <= atomic.rob;
      atomic_pdst       <= atomic.pdst;
      atomic_pdst_valid <= atomic.pdst_valid;
    end
    if ((head_state == HEAD_WAIT) && dc_resp_valid) begin
      answer_error   <= dc_resp_error;
      atomic_sc_fail <= dc_resp_sc_fail;
      if (head_amo == AMO_SC) answer_value <= XLEN'(dc_resp_sc_fail);
      else answer_value <= dc_resp_data;
    end
  end

  assign answer = (head_state == HEAD_DONE) && !head_from_sq && !head_discard;
  assign atomic_pass = (head_state == HEAD_DONE) && head_from_sq && !head_announced && !head_discard;
  assign atomic_word = (head_size == SIZE_W);
  assign atomic_tval = XLEN'(head_paddr);

  // The value an atomic leaves in memory, for the trace at its commit. Its sum and compares are
  // registered a cycle ahead of the result, which the commit needs many cycles later.
  logic amo_step;
  logic amo_word;
  amo_op_e amo_kind;
  xlen_t amo_a;
  xlen_t amo_b;
  xlen_t amo_sum;
  xlen_t amo_operand;
  logic [1:0] amo_less;

  always_ff @(posedge clk) begin
    if (!rst_n) amo_step <= 1'b0;
    else amo_step <= (head_state == HEAD_DONE) && head_from_sq;
  end

  always_ff @(posedge clk) begin
    if ((head_state == HEAD_DONE) && head_from_sq) begin
      amo_word <= (head_size == SIZE_W);
      amo_kind <= head_amo;
      amo_a <= amo_extend(head_size == SIZE_W, answer_value);
      amo_b <= amo_extend(head_size == SIZE_W, head_operand);
      // a word result keeps only the low half of the sum, so the operands need no extension
      amo_sum <= answer_value + head_operand;
      amo_operand <= head_operand;
      amo_less <= amo_compare(head_size == SIZE_W, answer_value, head_operand);
    end
    if (amo_step) begin
      atomic_value <= (amo_kind == AMO_SC) ? amo_operand :
          amo_result(amo_kind, amo_word, amo_a, amo_b, amo_sum, amo_less[1], amo_less[0]);
    end
  end

  assign dc_valid   = (head_state == HEAD_REQUEST);
  assign dc_io_load = head_io;
  assign dc_amo     = head_amo;
  assign dc_word    = (head_size == SIZE_W);
  assign dc_paddr   = head_paddr;
  assign dc_size    = head_size;
  assign dc_data    = head_operand;

  // Side effects hold interrupts off until the macro-op commits. A sent lr counts too, because
  // its reservation may be set after the trap has cleared it.
  always_ff @(posedge clk) begin
    if (!rst_n || flush) side_effect <= 1'b0;
    else if ((idle && start.valid) || atomic_start || dirty_start) side_effect <= 1'b1;
    else if (commit_first) side_effect <= 1'b0;
  end

endmodule
