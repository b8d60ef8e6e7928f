// measures, for every mispredicted branch, the cycles from the branch's F1 to
// the correct path's F1, and prints the best case and the averages at the end of the run
module dgf_latency_probe
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    dgf_ftq_if ftq,
    dgf_macro_if macro_ops,
    dgf_rob_alloc_if rob_alloc,
    dgf_dispatch_if dispatch,
    dgf_branch_if branch,
    dgf_flush_if flush,
    input vaddr_t branch_pc
);

  typedef struct {
    logic [VADDR_W-1:0] pc;
    longint unsigned    f1;
  } fetched_t;

  longint unsigned cycle;
  longint unsigned send_cycle[FTQ_DEPTH];
  longint unsigned f1_of_rob[ROB_DEPTH];
  fetched_t        decoded[$];
  longint unsigned waiting_since;
  bit              waiting;
  longint unsigned best;
  longint unsigned count;
  longint unsigned total;
  longint unsigned ready_count;
  longint unsigned ready_total;
  bit              ready_at_dispatch[ROB_DEPTH];
  bit              waiting_ready;
  logic [VADDR_W-1:0] best_pc;
  logic [VADDR_W-1:0] waiting_pc;

  initial begin
    best = '1;
    count = 0;
    total = 0;
    ready_count = 0;
    ready_total = 0;
    waiting = 0;
  end

  function automatic void record_latency();
    if (cycle - waiting_since < best) begin
      best = cycle - waiting_since;
      best_pc = waiting_pc;
    end
    total += cycle - waiting_since;
    count++;
    if (waiting_ready) begin
      ready_total += cycle - waiting_since;
      ready_count++;
    end
    waiting = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      decoded.delete();
      waiting = 0;
    end else begin
      cycle++;

      // the correct path enters F1 at the first block the icache takes after the redirect
      if (waiting && ftq.valid && ftq.ready) record_latency();
      if (ftq.valid && ftq.ready) send_cycle[ftq.ftq] = cycle;

      // branches in program order from decode to the rob
      for (int slot = 0; slot < DECODE_WIDTH; slot++) begin
        if (macro_ops.valid[slot] && macro_ops.ready) begin
          decoded.push_back('{macro_ops.op[slot].pc.addr, send_cycle[macro_ops.op[slot].pred.ftq]});
        end
      end
      for (int slot = 0; slot < RENAME_WIDTH; slot++) begin
        if (rob_alloc.valid[slot]) begin
          while (decoded.size() > 0 && decoded[0].pc != rob_alloc.op[slot].m.pc.addr) begin
            void'(decoded.pop_front());
          end
          if (decoded.size() > 0) begin
            f1_of_rob[rob_alloc.next_id[slot].idx] = decoded[0].f1;
            void'(decoded.pop_front());
          end
        end
      end

      // branches and jumps whose operands were ready when they entered their queue
      for (int write = 0; write < QUEUE_WRITES; write++) begin
        if (dispatch.valid[PIPE_ALUBR][write]) begin
          ready_at_dispatch[dispatch.uop[PIPE_ALUBR][write].rob.idx] =
              (!dispatch.uop[PIPE_ALUBR][write].psrc1_valid || dispatch.uop[PIPE_ALUBR][write].psrc1_ready) &&
              (!dispatch.uop[PIPE_ALUBR][write].psrc2_valid || dispatch.uop[PIPE_ALUBR][write].psrc2_ready);
        end
      end

      // everything between decode and the rob is younger than a resolving branch
      if ((branch.valid && branch.mispredict) || flush.valid) decoded.delete();
      if (branch.valid && branch.mispredict) begin
        waiting = 1;
        waiting_since = f1_of_rob[branch.rob.idx];
        waiting_pc = branch_pc.addr;
        waiting_ready = ready_at_dispatch[branch.rob.idx];
        // the redirect block can enter F1 in the cycle the branch resolves
        if (ftq.valid && ftq.ready && ftq.flush) record_latency();
      end
    end
  end

  final begin
    if (count > 0) begin
      // one literal, because a format built by concatenation is printed as text
      $display("mispredict latency: best %0d cycles from the branch's F1 to correct-path F1 (pc %h), average %0.1f over %0d mispredicts, average %0.1f over the %0d whose branch had its operands ready at dispatch",
               best, best_pc, real'(total) / count, count,
               (ready_count > 0) ? real'(ready_total) / ready_count : 0.0, ready_count);
    end else begin
      $display("mispredict latency: no mispredict measured");
    end
  end

endmodule

bind dgf_core dgf_latency_probe u_latency_probe (
    .clk      (clk),
    .rst_n    (rst_n),
    .ftq      (ftq),
    .macro_ops(macro_ops),
    .rob_alloc(rob_alloc),
    .dispatch (dispatch),
    .branch   (branch),
    .flush    (flush),
    .branch_pc(u_intex.done_uop_q[2].pc)
);
