module dgf_l2_respond
  import dgf_pkg::*;
  import dgf_l2_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic walking,

    // the pipe's response, decided in the lookup
    input logic                     respond,
    input logic                     respond_port,
    input mem_kind_e                respond_kind,
    input logic [L2_REQ_ID_W-1:0]   respond_id,
    input logic                     respond_error,
    input logic [L2Ports-1:0]       lookup_line_port,
    input logic [LINE_BYTES*8-1:0]  bank_data,

    // fill-buffer answers
    input logic                    buffer_start,
    input logic                    buffer_start_port,
    input logic                    buffer_bypass,
    input logic                    buffer_bypass_port,
    input logic                    buffer_answer_valid,
    input logic                    buffer_answer_port,
    input logic [L2_REQ_ID_W-1:0]  buffer_answer_id,
    input logic [LINE_BYTES*8-1:0] buffer_answer_data,

    // the uncached beat and its requester
    input logic                   uc_beat_valid,
    input beat_t                  uc_beat_data,
    input logic                   uc_beat_error,
    input logic                   uc_read_port,
    input logic [L2_REQ_ID_W-1:0] uc_read_id,

    output logic [L2Ports-1:0] gap_ok,
    output logic               hold_valid,
    output logic               hold_port,
    output mem_kind_e          hold_kind,
    output logic [L2Ports-1:0] answer_allowed,
    output logic [L2Ports-1:0] bypass_allowed,
    output logic               uc_response_go,

    output logic      [L2Ports-1:0]                   out_valid,
    output mem_kind_e [L2Ports-1:0]                   out_kind,
    output logic      [L2Ports-1:0][L2_REQ_ID_W-1:0]  out_id,
    output logic      [L2Ports-1:0]                   out_error,
    output logic      [L2Ports-1:0][LINE_BYTES*8-1:0] out_data
);

  logic [L2Ports-1:0][2:0] line_gap;
  logic [L2Ports-1:0][2:0] line_gap_next;
  logic [L2_REQ_ID_W-1:0] hold_id;
  logic hold_error;
  logic resp_valid;
  logic resp_port;
  mem_kind_e resp_kind;
  logic [L2_REQ_ID_W-1:0] resp_id;
  logic resp_error;

  // a line answer needs exactly four cycles since the last one to the same requester, and no
  // pipe response may meet it
  always_comb begin
    for (int p = 0; p < L2Ports; p++) begin
      answer_allowed[p] = !walking && (line_gap[p] <= 3'd4) && !lookup_line_port[p];
      bypass_allowed[p] = (line_gap[p] == '0) && !lookup_line_port[p] &&
          !(hold_valid && (hold_port == 1'(p)));
    end
  end

  // the pipe's own responses go out two cycles after the lookup, after the request's ready, and
  // an uncached read's in any cycle its requester has no other response
  assign uc_response_go = uc_beat_valid &&
      !(resp_valid && (resp_port == uc_read_port)) &&
      !(buffer_answer_valid && (buffer_answer_port == uc_read_port));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      resp_valid <= 1'b0;
      line_gap <= '0;
      gap_ok <= '1;
    end else begin
      hold_valid <= respond;
      resp_valid <= hold_valid;
      line_gap <= line_gap_next;
      for (int p = 0; p < L2Ports; p++) begin
        gap_ok[p] <= (line_gap_next[p] <= 3'(LineResponseGap - 2));
      end
    end
  end

  always_comb begin
    for (int p = 0; p < L2Ports; p++) begin
      line_gap_next[p] = (line_gap[p] != '0) ? line_gap[p] - 1'b1 : '0;
    end
    if (respond && (respond_kind == MEM_READ_LINE)) begin
      line_gap_next[respond_port] = 3'(LineResponseGap);
    end
    // a bypass answer leaves in the next cycle and a job's five cycles after its start, so
    // the job's claim covers the wait
    if (buffer_bypass) begin
      line_gap_next[buffer_bypass_port] = 3'(LineResponseGap);
    end
    if (buffer_start) begin
      line_gap_next[buffer_start_port] = 3'(LineResponseGap + 3);
    end
  end

  always_ff @(posedge clk) begin
    if (respond) begin
      hold_port  <= respond_port;
      hold_kind  <= respond_kind;
      hold_id    <= respond_id;
      hold_error <= respond_error;
    end
    resp_port  <= hold_port;
    resp_kind  <= hold_kind;
    resp_id    <= hold_id;
    resp_error <= hold_error;
  end

  always_comb begin
    out_valid = '0;
    out_kind = '{default: MEM_READ_IO};
    out_id = '{default: uc_read_id};
    out_error = '{default: uc_beat_error};
    if (uc_response_go) begin
      out_valid[uc_read_port] = 1'b1;
    end
    if (resp_valid) begin
      out_valid[resp_port] = 1'b1;
      out_kind[resp_port] = resp_kind;
      out_id[resp_port] = resp_id;
      out_error[resp_port] = resp_error;
    end
    if (buffer_answer_valid) begin
      out_valid[buffer_answer_port] = 1'b1;
      out_kind[buffer_answer_port] = MEM_READ_LINE;
      out_id[buffer_answer_port] = buffer_answer_id;
      out_error[buffer_answer_port] = 1'b0;
    end
    // the i-cache makes no uncached reads, so only the d-cache's data can come from a beat
    out_data[0] = (buffer_answer_valid && !buffer_answer_port) ? buffer_answer_data : bank_data;
    out_data[1] = (buffer_answer_valid && buffer_answer_port) ? buffer_answer_data :
        (resp_valid && resp_port) ? bank_data : {BEATS_PER_LINE{uc_beat_data}};
  end

endmodule
