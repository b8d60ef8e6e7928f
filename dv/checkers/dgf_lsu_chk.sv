module dgf_lsu_chk
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  replay_announce,
    input logic                  exec_ld_valid,
    input logic                  load_valid,
    input logic                  load_kill,
    input logic                  load_hit,
    input logic                  load_miss,
    input logic                  load_nack,
    input logic                  store_valid,
    input logic                  store_ready,
    input logic   [ PADDR_W-1:3] store_paddr,
    input xlen_t                 store_data,
    input logic   [         7:0] store_mask,
    input logic   [SQ_IDX_W-1:0] store_id,
    input logic                  head_valid,
    input logic                  head_ready,
    input paddr_t                head_paddr,
    input logic                  head_resp_valid,
    input logic                  load_cancel,
    input logic                  load_cancel_fp,
    input preg_t                 load_cancel_pdst,
    input logic                  wb_int_valid,
    input preg_t                 wb_int_pdst,
    input logic                  wb_fp_valid,
    input logic                  done_ld_valid,
    input logic                  done_ld_replay,
    input logic                  done_ld_exc,
    input logic   [  LQ_IDX_W:0] lq_free,
    input logic   [  SQ_IDX_W:0] sq_free,
    input logic                  sq_empty,
    input logic                  side_effect_pending,
    input logic   [LQ_DEPTH-1:0] lq_released,
    input logic   [LQ_DEPTH-1:0] lq_done,
    input logic   [SQ_DEPTH-1:0] sq_freed,
    input logic   [SQ_DEPTH-1:0] sq_landed
);

  // issue leaves the load pipe's slot free after a replay is announced
  assert property (@(posedge clk) disable iff (!rst_n) replay_announce |=> !exec_ld_valid)
  else $error("exec_ld valid in the slot taken by a replay");

  // one answer at most per load
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({load_hit, load_miss, load_nack}))
  else $error("load answered hit, miss and nack together");

  assert property (@(posedge clk) disable iff (!rst_n) load_kill |-> $past(load_valid))
  else $error("load killed in DC1 without an access in AG");

  // the drain holds its request until taken
  assert property (@(posedge clk) disable iff (!rst_n)
                   store_valid && !store_ready |=> store_valid && $stable(
      store_paddr
  ) && $stable(
      store_data
  ) && $stable(
      store_mask
  ) && $stable(
      store_id
  ))
  else $error("store drain request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) store_valid |-> store_mask != 8'h00)
  else $error("store drain without bytes");

  // head accesses are held until taken, and one is in flight at a time
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid && !head_ready |=> head_valid && $stable(
      head_paddr
  ))
  else $error("head request changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) head_valid && head_ready |=> !head_valid)
  else $error("second head request before the first answered");

  // an uncached load, lr, sc or amo keeps interrupts off from its send until it commits
  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid |-> side_effect_pending)
  else $error("head access sent without side_effect_pending");

  // a load cancelled in DC2 never writes its register from DC3
  assert property (@(posedge clk) disable iff (!rst_n)
                   load_cancel && !load_cancel_fp |=>
                   !(wb_int_valid && wb_int_pdst == $past(
      load_cancel_pdst
  )))
  else $error("cancelled load wrote back");

  assert property (@(posedge clk) disable iff (!rst_n) !(wb_int_valid && wb_fp_valid))
  else $error("load wrote both register files");

  assert property (@(posedge clk) disable iff (!rst_n)
                   done_ld_valid && done_ld_replay |-> !done_ld_exc)
  else $error("load completion both replays and faults");

  assert property (@(posedge clk) disable iff (!rst_n)
                   lq_free <= (LQ_IDX_W + 1)'(LQ_DEPTH) && sq_free <= (SQ_IDX_W + 1)'(SQ_DEPTH))
  else $error("free count above the queue depth");

  // younger stores may wait uncommitted behind a fence, so only the drain is checked
  assert property (@(posedge clk) disable iff (!rst_n) sq_empty |-> !store_valid)
  else $error("store queue empty with a store draining");

  // a load leaves the queue at commit only once complete, a store only once written
  assert property (@(posedge clk) disable iff (!rst_n) (lq_released & ~lq_done) == '0)
  else $error("load queue released an incomplete load");

  assert property (@(posedge clk) disable iff (!rst_n) (sq_freed & ~sq_landed) == '0)
  else $error("store queue freed a store that has not landed");

endmodule
