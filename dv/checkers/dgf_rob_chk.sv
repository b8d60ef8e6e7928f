module dgf_rob_chk
  import dgf_pkg::*;
  import dgf_rob_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [RENAME_WIDTH-1:0] alloc_valid,
    input rob_id_t    [RENAME_WIDTH-1:0] next_id,
    input rob_count_t                    free,

    input logic      [NumDonePorts-1:0] done_request,
    input rob_id_t   [NumDonePorts-1:0] done_rob,
    input uop_part_e [NumDonePorts-1:0] done_part,

    input logic    mispredict,
    input rob_id_t mispredict_rob,

    input rob_id_t    head,
    input rob_count_t count,
    input logic       window_closed,
    input rob_event_t event_q,

    input logic [COMMIT_WIDTH-1:0] commit_valid,
    input logic                    head_valid,
    input logic                    flush_valid,
    input logic                    trap_valid,

    input logic read_valid,
    input logic write_valid,

    input logic dcache_clean_request,
    input logic dcache_clean_done,
    input logic icache_invalidate_request,
    input logic icache_invalidate_done,
    input logic sfence_request,
    input logic sfence_done
);

  // allocation
  a_alloc_prefix :
  assert property (@(posedge clk) disable iff (!rst_n) ((alloc_valid & (alloc_valid + 1'b1)) == '0))
  else $error("allocation valid bits are not a prefix");

  a_alloc_fits :
  assert property (@(posedge clk) disable iff (!rst_n) rob_count_t'($countones(
      alloc_valid
  )) <= free)
  else $error("allocation of %0d with %0d free", $countones(alloc_valid), free);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count <= rob_count_t'(ROB_DEPTH)) && (free == rob_count_t'(ROB_DEPTH) - count))
  else $error("free %0d and count %0d disagree", free, count);

  a_next_id :
  assert property (@(posedge clk) disable iff (!rst_n) next_id[0] == rob_add(
      head, ROB_IDX_W'(count)
  ))
  else $error("next id is not head plus count");

  // the entry array is read a cycle ahead, so a micro-op never completes in the cycle after its
  // allocation
  for (genvar p = 0; p < NumDonePorts; p++) begin : g_port
    for (genvar j = 0; j < RENAME_WIDTH; j++) begin : g_slot
      a_no_early_completion :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          alloc_valid[j]
      ) && !window_closed |-> !(done_request[p] && (done_rob[p] == $past(
          next_id[j]
      ))))
      else $error("port %0d completes rob %0d one cycle after its allocation", p, done_rob[p]);
    end

    a_part_known :
    assert property (@(posedge clk) disable iff (!rst_n) done_request[p] |-> !$isunknown(
        {done_rob[p], done_part[p]}
    ))
    else $error("unknown completion on port %0d", p);
  end

  // a mispredicting branch is still in the window
  a_mispredict_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      mispredict && !window_closed |-> (rob_distance(
      head, mispredict_rob
  ) < count))
  else $error("mispredict of rob %0d outside the window", mispredict_rob);

  a_event_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) event_q.valid |-> (rob_distance(
      head, event_q.rob
  ) < count))
  else $error("recorded exception outside the window");

  // commit
  a_commit_prefix :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((commit_valid & (commit_valid + 1'b1)) == '0))
  else $error("commit valid bits are not a prefix");

  a_commit_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {commit_valid, head_valid, flush_valid, trap_valid}
  ))
  else $error("unknown commit, flush or trap output");

  a_flush_alone :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> (commit_valid == '0))
  else $error("flush in a cycle that commits");

  a_trap_alone :
  assert property (@(posedge clk) disable iff (!rst_n) trap_valid |-> (commit_valid == '0))
  else $error("trap in a cycle that commits");

  a_trap_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) trap_valid |-> ##2 flush_valid)
  else $error("trap without its flush");

  a_head_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_valid |-> !head_valid)
  else $error("head valid while flushing");

  // fence handshakes
  a_fence_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {dcache_clean_request, icache_invalidate_request, sfence_request}
  ))
  else $error("more than one fence request");

  a_clean_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dcache_clean_request && !dcache_clean_done |=> dcache_clean_request)
  else $error("d-cache clean request dropped before done");

  a_invalidate_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      icache_invalidate_request && !icache_invalidate_done |=> icache_invalidate_request)
  else $error("i-cache invalidate request dropped before done");

  a_sfence_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sfence_request && !sfence_done |=> sfence_request)
  else $error("sfence request dropped before done");

  // csr port
  a_csr_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({read_valid, write_valid}))
  else $error("unknown csr access");

endmodule
