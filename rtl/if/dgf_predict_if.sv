// decode and fetch: the block's prediction, branch records, decode redirects
interface dgf_predict_if;
  import dgf_pkg::*;

  // prediction of a block, read by ftq index in the cycle its packet leaves the icache;
  // pred_offset is the last halfword of the predicted-taken instruction
  ftq_idx_t                                          read_ftq;
  // decode takes a packet
  logic                                              read_valid;
  logic                                              pred_taken;
  logic     [FETCH_OFFSET_W-1:1]                     pred_offset;
  vaddr_t                                            pred_target;

  // branch records for conditional branches and jalr, in program order, at most one a cycle;
  // a record is made when valid and ready meet, and record_idx names it in that cycle. A branch
  // that straddles two blocks is recorded in its first block at offset 15, with record_straddle.
  logic     [  DECODE_WIDTH-1:0]                     record_valid;
  logic     [  DECODE_WIDTH-1:0]                     record_ready;
  logic     [  DECODE_WIDTH-1:0][     BRQ_IDX_W-1:0] record_idx;
  logic     [  DECODE_WIDTH-1:0]                     record_jalr;
  logic     [  DECODE_WIDTH-1:0]                     record_call;
  logic     [  DECODE_WIDTH-1:0]                     record_return;
  logic     [  DECODE_WIDTH-1:0][     FTQ_IDX_W-1:0] record_ftq;
  logic     [  DECODE_WIDTH-1:0][FETCH_OFFSET_W-1:1] record_offset;
  logic     [  DECODE_WIDTH-1:0]                     record_straddle;

  // decode-time redirect of a direct jump or a missed call/return
  logic                                              redirect_valid;
  vaddr_t                                            redirect_pc;
  ftq_idx_t                                          redirect_ftq;
  logic                                              redirect_call;
  logic                                              redirect_return;
  vaddr_t                                            redirect_link;
  // set for a taken jump ending just before redirect_link; clear when the
  // block's predicted exit was wrong and fetch resumes in order at redirect_pc
  logic                                              redirect_taken;
  // the instruction ending just before redirect_link straddles two blocks
  logic                                              redirect_straddle;

  // a block fully decoded leaves the ftq with every older one; has_branch trains the filter
  logic                                              release_valid;
  ftq_idx_t                                          release_ftq;
  logic                                              release_has_branch;

  modport fetch(
      input read_ftq,
      input read_valid,
      output pred_taken,
      output pred_offset,
      output pred_target,
      input record_valid,
      output record_ready,
      output record_idx,
      input record_jalr,
      input record_call,
      input record_return,
      input record_ftq,
      input record_offset,
      input record_straddle,
      input redirect_valid,
      input redirect_pc,
      input redirect_ftq,
      input redirect_call,
      input redirect_return,
      input redirect_link,
      input redirect_taken,
      input redirect_straddle,
      input release_valid,
      input release_ftq,
      input release_has_branch
  );
  modport decode(
      output read_ftq,
      output read_valid,
      input pred_taken,
      input pred_offset,
      input pred_target,
      output record_valid,
      input record_ready,
      input record_idx,
      output record_jalr,
      output record_call,
      output record_return,
      output record_ftq,
      output record_offset,
      output record_straddle,
      output redirect_valid,
      output redirect_pc,
      output redirect_ftq,
      output redirect_call,
      output redirect_return,
      output redirect_link,
      output redirect_taken,
      output redirect_straddle,
      output release_valid,
      output release_ftq,
      output release_has_branch
  );
endinterface
