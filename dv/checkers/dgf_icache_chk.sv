module dgf_icache_chk
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ftq_valid,
    input logic ftq_ready,
    input logic ftq_flush,

    input logic                                   packet_valid,
    input logic                                   packet_ready,
    input vaddr_t                                 packet_pc,
    input logic       [FETCH_HALFWORDS-1:0]       packet_halfword_valid,
    input logic       [FETCH_HALFWORDS-1:0][15:0] packet_data,
    input ftq_idx_t                               packet_ftq,
    input logic                                   packet_fault,
    input exc_cause_e                             packet_cause,

    input logic                        req_valid,
    input logic                        req_ready,
    input mem_kind_e                   req_kind,
    input paddr_t                      req_addr,
    input logic      [L2_REQ_ID_W-1:0] req_id,
    input logic                        resp_valid,
    input logic      [L2_REQ_ID_W-1:0] resp_id,

    input logic invalidate_request,
    input logic invalidate_done,

    input logic       walking,
    input logic [1:0] queue_count,
    input logic [1:0] count_next,
    input logic       head_ready,
    input logic       head_waiting,
    input logic       f1_read,
    input logic       fill_valid,
    input logic       install_read,
    input logic       install_write,
    input logic       f2_lookup,
    input logic       refill_busy,
    input logic [3:0] way_hit
);

  localparam int unsigned Sources = 3;

  // packet handshake
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({packet_valid, ftq_ready}))
  else $error("%m: unknown packet valid or ftq ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      packet_valid && !packet_ready && !ftq_flush |=> packet_valid && $stable(
      {packet_pc, packet_halfword_valid, packet_data, packet_ftq, packet_fault, packet_cause}
  ))
  else $error("%m: packet changed before decode took it");

  assert property (@(posedge clk) disable iff (!rst_n) packet_valid && packet_fault |->
      (packet_cause == EXC_INSN_ACCESS) || (packet_cause == EXC_INSN_PAGE))
  else $error("%m: fault cause %0d is not a fetch fault", packet_cause);

  assert property (@(posedge clk) disable iff (!rst_n) packet_valid |->
      packet_halfword_valid == ({FETCH_HALFWORDS{1'b1}} << packet_pc.addr[FETCH_OFFSET_W-1:1]))
  else $error("%m: halfword valid bits do not start at the block offset");

  // refill requests
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      {req_kind, req_addr, req_id}
  ))
  else $error("%m: refill request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) req_valid |->
      (req_kind == MEM_READ_LINE) && (32'(req_id) < Sources) &&
      (req_addr[LINE_OFFSET_W-1:0] == '0))
  else $error("%m: malformed refill request");

  assert property (@(posedge clk) disable iff (!rst_n) walking |-> !req_valid)
  else $error("%m: refill request during the tag walk");

  // one request per source, one response per request
  logic [Sources-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int s = 0; s < Sources; s++) begin
        if (req_valid && req_ready && (32'(req_id) == s)) begin
          outstanding[s] <= 1'b1;
        end else if (resp_valid && (32'(resp_id) == s)) begin
          outstanding[s] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_ready |->
      !outstanding[req_id[1:0]])
  else $error("%m: second request from source %0d", req_id);

  assert property (@(posedge clk) disable iff (!rst_n) resp_valid |->
      (32'(resp_id) < Sources) && outstanding[resp_id[1:0]])
  else $error("%m: response for source %0d with no request out", resp_id);

  // fence.i: one done pulse per request, with nothing left to refill
  assert property (@(posedge clk) disable iff (!rst_n) invalidate_done |-> invalidate_request)
  else $error("%m: invalidate done without a request");

  assert property (@(posedge clk) disable iff (!rst_n) invalidate_done |=> !invalidate_done)
  else $error("%m: invalidate done longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) invalidate_done |->
      (outstanding == '0) && !refill_busy && !req_valid)
  else $error("%m: invalidate done with a refill in flight");

  // array sharing
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_valid && f1_read))
  else $error("%m: line write and f1 read in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(walking && (install_read || install_write || fill_valid)))
  else $error("%m: refill during the tag walk");

  assert property (@(posedge clk) disable iff (!rst_n) install_write |-> !f2_lookup)
  else $error("%m: tag install and f2 lookup share the comparators");

  // replay queue
  assert property (@(posedge clk) disable iff (!rst_n) (queue_count <= 2'd2) &&
      (ftq_flush || (count_next <= 2'd2)))
  else $error("%m: replay queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) (queue_count != '0) && !ftq_flush |->
      !ftq_ready)
  else $error("%m: new block taken past a waiting replay");

  assert property (@(posedge clk) disable iff (!rst_n) head_ready == ((queue_count != '0) &&
      !head_waiting))
  else $error("%m: replay head ready flag disagrees with the queue");

  // coverage of the refill paths
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == '1);
  cover property (@(posedge clk) disable iff (!rst_n) ftq_flush && (outstanding != '0));
  cover property (@(posedge clk) disable iff (!rst_n) invalidate_request && (outstanding != '0));
  cover property (@(posedge clk) disable iff (!rst_n) queue_count == 2'd2);

  // a line is held in at most one way of its set
  assert property (@(posedge clk) disable iff (!rst_n || walking)
                   !$isunknown(way_hit) |-> $onehot0(way_hit))
  else $error("icache: a line hits in more than one way");

endmodule
