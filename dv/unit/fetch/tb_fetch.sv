module tb_fetch;
  import dgf_pkg::*;

  localparam logic [39:0] ResetVector = 40'h00_8000_0000;
  localparam int MaxCycles = 200000;
  localparam int BackEndLatency = 6;
  localparam int Depth = 20;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  dgf_ftq_if ftq ();
  dgf_predict_if predict ();
  dgf_branch_if branch ();
  dgf_commit_if commit ();
  dgf_flush_if flush ();
  dgf_fence_if fence ();
  dgf_event_if events ();

  dgf_fetch dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .reset_vector(ResetVector),
      .ftq         (ftq.fetch),
      .predict     (predict.fetch),
      .branch      (branch.sink),
      .commit      (commit.sink),
      .flush       (flush.sink),
      .fence       (fence.fetch),
      .events      (events.fetch)
  );

  int errors = 0;

  task automatic fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // the program: every instruction is four bytes; missing addresses are plain
  typedef enum {
    PLAIN,
    COND,
    JAL,
    CALL,
    RET,
    INDIRECT,
    STOP
  } kind_e;

  typedef struct {
    kind_e     kind;
    bit [47:0] target;
    int        period;
    int        phase;
    bit        loop;
  } insn_t;

  insn_t code[bit [47:0]];

  function automatic insn_t at(bit [47:0] pc);
    if (code.exists(pc)) return code[pc];
    return '{kind: PLAIN, target: 0, period: 0, phase: 0, loop: 0};
  endfunction

  // program layout
  localparam bit [47:0] LoopStart = 48'h8000_0000;
  localparam bit [47:0] LongLoop = 48'h8000_1000;
  localparam bit [47:0] CallMain = 48'h8000_2000;
  localparam bit [47:0] Functions = 48'h8000_3000;
  localparam bit [47:0] AltLoop = 48'h8000_4000;
  localparam bit [47:0] TwoBlockLoop = 48'h8000_4800;
  localparam bit [47:0] RandomCode = 48'h8000_5000;
  localparam bit [47:0] IndirectTargets = 48'h8000_6000;
  localparam bit [47:0] Finish = 48'h8000_7000;

  int loop_trips = 300;
  int long_trips = 40;
  int call_rounds = 4;
  int random_trips = 120;
  int alt_trips = 60;
  int two_block_trips = 200;

  initial begin
    // a tight taken loop of eight instructions
    code[LoopStart+28] = '{
        kind: COND,
        target: LoopStart,
        period: loop_trips,
        phase: 0,
        loop: 1
    };
    code[LoopStart+32] = '{kind: JAL, target: LongLoop, period: 0, phase: 0, loop: 0};
    // a loop of eight branch-free blocks
    code[LongLoop+252] = '{
        kind: COND,
        target: LongLoop,
        period: long_trips,
        phase: 0,
        loop: 1
    };
    code[LongLoop+256] = '{kind: JAL, target: AltLoop, period: 0, phase: 0, loop: 0};
    // a block whose last branch alternates, then a loop of two blocks
    code[AltLoop+28] = '{kind: COND, target: AltLoop + 64, period: 2, phase: 0, loop: 0};
    code[AltLoop+92] = '{kind: COND, target: AltLoop, period: alt_trips, phase: 0, loop: 1};
    code[AltLoop+96] = '{kind: JAL, target: TwoBlockLoop, period: 0, phase: 0, loop: 0};
    code[TwoBlockLoop+60] = '{
        kind: COND,
        target: TwoBlockLoop,
        period: two_block_trips,
        phase: 0,
        loop: 1
    };
    code[TwoBlockLoop+64] = '{kind: JAL, target: CallMain, period: 0, phase: 0, loop: 0};
    // a call chain deeper than the return stack, run several times
    code[CallMain+0] = '{kind: CALL, target: Functions, period: 0, phase: 0, loop: 0};
    code[CallMain+4] = '{kind: COND, target: CallMain, period: call_rounds, phase: 0, loop: 1};
    code[CallMain+8] = '{kind: JAL, target: RandomCode, period: 0, phase: 0, loop: 0};
    for (int f = 0; f < Depth; f++) begin
      if (f < Depth - 1) begin
        code[Functions+f*64+8] = '{
            kind: CALL,
            target: Functions + (f + 1) * 64,
            period: 0,
            phase: 0,
            loop: 0
        };
      end
      code[Functions+f*64+16] = '{kind: RET, target: 0, period: 0, phase: 0, loop: 0};
    end
    // branches with patterns and an indirect jump
    for (int b = 0; b < 12; b++) begin
      code[RandomCode+b*20+8] = '{
          kind: COND,
          target: RandomCode + b * 20 + 16,
          period: 2 + b % 4,
          phase: b,
          loop: 0
      };
    end
    code[RandomCode+240] = '{kind: INDIRECT, target: 0, period: 3, phase: 0, loop: 0};
    for (int t = 0; t < 3; t++) begin
      code[IndirectTargets+t*64+12] = '{
          kind: JAL,
          target: RandomCode + 248,
          period: 0,
          phase: 0,
          loop: 0
      };
    end
    code[RandomCode+248] = '{
        kind: COND,
        target: RandomCode,
        period: random_trips,
        phase: 0,
        loop: 1
    };
    code[RandomCode+252] = '{kind: JAL, target: Finish, period: 0, phase: 0, loop: 0};
    code[Finish] = '{kind: STOP, target: Finish, period: 0, phase: 0, loop: 0};
  end

  // architectural state of the back end
  int trip_count[bit [47:0]];
  int visit_count[bit [47:0]];
  bit [47:0] call_stack[$];
  bit [47:0] arch_pc;
  bit finished;

  function automatic bit block_has_control(bit [47:0] block);
    for (int i = 0; i < 8; i++) begin
      if (at({block[47:5], 5'b0} + i * 4).kind != PLAIN) return 1;
    end
    return 0;
  endfunction

  // outcome of the instruction at the architectural pc; advances the state
  task automatic execute(input bit [47:0] pc, output bit taken, output bit [47:0] next);
    insn_t insn;
    int visits;
    insn  = at(pc);
    taken = 0;
    next  = pc + 4;
    case (insn.kind)
      COND: begin
        if (insn.loop) begin
          // loop branch: taken period-1 times, then falls through
          trip_count[pc]++;
          taken = (trip_count[pc] % insn.period) != 0;
        end else begin
          visits = visit_count[pc]++;
          taken  = ((visits + insn.phase) % insn.period) == 0;
        end
        if (taken) next = insn.target;
      end
      JAL: begin
        taken = 1;
        next  = insn.target;
      end
      CALL: begin
        taken = 1;
        next  = insn.target;
        call_stack.push_back(pc + 4);
      end
      RET: begin
        taken = 1;
        next  = call_stack.pop_back();
      end
      INDIRECT: begin
        visits = visit_count[pc]++;
        taken  = 1;
        next   = IndirectTargets + (visits % insn.period) * 64;
      end
      STOP: begin
        taken = 1;
        next  = pc;
      end
      default: ;
    endcase
  endtask

  // icache model: blocks leave the ftq, arrive in decode two cycles later
  typedef struct {
    bit [47:0] pc;
    ftq_idx_t  ftq;
    int        ready_at;
    bit        pred_taken;
    bit [3:0]  pred_offset;
    bit [47:0] pred_target;
  } block_t;

  block_t icache_pipe[$];
  int cycle = 0;

  // decoded instructions in flight to the back end
  typedef struct {
    bit [47:0] pc;
    kind_e     kind;
    bit        pred_taken;
    bit [47:0] pred_target;
    bit        has_record;
    brq_idx_t  record;
    int        ready_at;
  } flight_t;

  flight_t in_flight[$];
  brq_idx_t commit_queue[$];

  // decode model state
  bit decoding;
  block_t current;
  bit [47:0] decode_pc;
  bit block_branch;

  // statistics
  int mispredicts = 0;
  int decode_redirects = 0;
  int jal_redirects[bit [47:0]];
  int loop_mispredicts_late = 0;
  int return_mispredicts = 0;
  int returns = 0;
  int indirects = 0;
  int indirect_mispredicts = 0;
  int launches = 0;
  int gated_launches = 0;
  int long_loop_launches = 0;
  int long_loop_gated = 0;
  int loop_cycles = 0;
  int loop_blocks = 0;
  // launches of the last two cycles
  logic [1:0] launched = '0;
  always @(posedge clk) launched <= {launched[0], rst_n && dut.p0_launch};

  int loop_near_cycles = 0;
  int loop_near_blocks = 0;
  int loop_all_blocks = 0;
  int loop_ubtb_redirects = 0;
  int loop_ubtb_overrides = 0;
  int two_block_cycles = 0;
  int two_block_blocks = 0;
  int retired = 0;
  int pattern_branches = 0;
  int pattern_mispredicts = 0;
  int bimodal_mispredicts = 0;
  int bimodal_model[bit [47:0]];
  int reset_left = 0;
  int resets_seen = 0;
  bit fence_done = 0;
  bit fence_check = 0;
  int fences_seen = 0;
  bit sfence_done = 0;
  bit sfence_check = 0;
  int sfences_seen = 0;
  bit walk_check = 0;
  localparam int ResetCycle = 3000;

  // decode redirect and record outputs, driven between edges
  initial begin
    predict.read_ftq                = 0;
    predict.read_valid              = 0;
    predict.record_valid            = 0;
    predict.record_jalr             = 0;
    predict.record_call             = 0;
    predict.record_return           = 0;
    predict.record_ftq              = 0;
    predict.record_offset           = 0;
    predict.record_straddle         = 0;
    predict.redirect_valid          = 0;
    predict.redirect_pc             = 0;
    predict.redirect_ftq            = 0;
    predict.redirect_call           = 0;
    predict.redirect_return         = 0;
    predict.redirect_link           = 0;
    predict.redirect_taken          = 0;
    predict.redirect_straddle       = 0;
    predict.release_valid           = 0;
    predict.release_ftq             = 0;
    predict.release_has_branch      = 0;
    branch.valid                    = 0;
    branch.mispredict               = 0;
    branch.record_valid             = 0;
    branch.tag                      = 0;
    branch.rob                      = 0;
    branch.lq                       = 0;
    branch.sq                       = 0;
    commit.valid                    = 0;
    commit.record                   = 0;
    flush.valid                     = 0;
    flush.pc                        = 0;
    fence.icache_invalidate_request = 0;
    fence.icache_invalidate_done    = 0;
    fence.sfence_request            = 0;
    ftq.ready                       = 0;
  end

  function automatic vaddr_t va(bit [47:0] pc);
    return '{invalid: 1'b0, addr: pc};
  endfunction

  task automatic drop_front_end();
    icache_pipe.delete();
    decoding = 0;
  endtask

  // back end: resolve in order; returns 1 on a mispredict
  task automatic back_end(output bit killed);
    flight_t f;
    bit taken;
    bit [47:0] next;
    bit resolved;
    killed   = 0;
    resolved = 0;
    for (int slot = 0; slot < 4 && in_flight.size() > 0 && !killed; slot++) begin
      f = in_flight[0];
      if (f.ready_at > cycle) break;
      if (f.has_record && resolved) break;
      void'(in_flight.pop_front());
      if (f.pc != arch_pc) begin
        fail($sformatf("instruction at %h reached the back end, expected %h", f.pc, arch_pc));
        arch_pc = f.pc;
      end
      execute(f.pc, taken, next);
      retired++;
      if (f.kind == STOP) begin
        finished = 1;
        break;
      end
      arch_pc = next;
      if (!f.has_record) continue;
      resolved            = 1;
      branch.valid        = 1;
      branch.record_valid = 1;
      branch.record       = f.record;
      branch.taken        = taken;
      branch.target       = va((f.kind == COND) ? at(f.pc).target : next);
      branch.redirect_pc  = va(next);
      if (f.kind == RET) returns++;
      if (f.kind == INDIRECT) indirects++;
      if (f.kind == COND && !at(f.pc).loop) begin
        // a per-branch two-bit counter, the baseline a history predictor must beat
        pattern_branches++;
        if (!bimodal_model.exists(f.pc)) bimodal_model[f.pc] = 1;
        if ((bimodal_model[f.pc] >= 2) != taken) bimodal_mispredicts++;
        if (taken && bimodal_model[f.pc] < 3) bimodal_model[f.pc]++;
        if (!taken && bimodal_model[f.pc] > 0) bimodal_model[f.pc]--;
      end
      if ((f.kind == COND && f.pred_taken != taken) ||
          (f.kind == COND && taken && f.pred_target != next) ||
          (f.kind != COND && (!f.pred_taken || f.pred_target != next))) begin
        branch.mispredict = 1;
        mispredicts++;
        if (f.pc == LoopStart + 28 && trip_count[f.pc] > 20 && trip_count[f.pc] < loop_trips - 1)
          loop_mispredicts_late++;
        if (f.kind == RET) return_mispredicts++;
        if (f.kind == INDIRECT) indirect_mispredicts++;
        if (f.kind == COND && !at(f.pc).loop) pattern_mispredicts++;
        killed = 1;
        in_flight.delete();
        drop_front_end();
      end
      commit_queue.push_back(f.record);
    end
  endtask

  // decode model: up to four instructions of the current block a cycle, one record
  task automatic decode_step();
    bit [47:0] block_end;
    bit exit_here;
    bit [3:0] end_offset;
    insn_t insn;
    bit records_used;
    bit [47:0] target;

    if (!decoding && icache_pipe.size() > 0 && icache_pipe[0].ready_at <= cycle) begin
      current      = icache_pipe.pop_front();
      decoding     = 1;
      decode_pc    = current.pc;
      block_branch = 0;
    end
    if (!decoding) return;

    records_used = 0;
    block_end = {current.pc[47:5], 5'b0} + 32;
    for (int n = 0; n < 4; n++) begin
      insn = at(decode_pc);
      end_offset = decode_pc[4:1] + 1;
      exit_here = current.pred_taken && (current.pred_offset == end_offset);

      // a predicted exit on the first half of an instruction
      if (current.pred_taken && current.pred_offset == decode_pc[4:1]) begin
        predict.redirect_valid = 1;
        predict.redirect_pc    = va(decode_pc);
        predict.redirect_ftq   = current.ftq;
        predict.redirect_taken = 0;
        predict.redirect_call  = 0;
        predict.redirect_link  = va(decode_pc + 2);
        decode_redirects++;
        predict.release_valid      = 1;
        predict.release_ftq        = current.ftq;
        predict.release_has_branch = 1;
        drop_front_end();
        return;
      end

      if (insn.kind == COND || insn.kind == RET || insn.kind == INDIRECT) begin
        if (records_used || !predict.record_ready[0]) return;
        records_used = 1;
        predict.record_valid[0]  = 1;
        predict.record_jalr[0]   = (insn.kind != COND);
        predict.record_call[0]   = 0;
        predict.record_return[0] = (insn.kind == RET);
        predict.record_ftq[0]    = current.ftq;
        predict.record_offset[0] = end_offset;
        in_flight.push_back('{pc: decode_pc, kind: insn.kind, pred_taken: exit_here,
                            pred_target: exit_here ? current.pred_target : decode_pc + 4,
                            has_record: 1, record: predict.record_idx[0],
                            ready_at: cycle + BackEndLatency});
      end else begin
        in_flight.push_back('{pc: decode_pc, kind: insn.kind, pred_taken: exit_here,
                            pred_target: current.pred_target, has_record: 0, record: 0,
                            ready_at: cycle + BackEndLatency});
      end
      if (insn.kind != PLAIN) block_branch = 1;

      // direct jumps the predictor missed
      if ((insn.kind == JAL || insn.kind == CALL || insn.kind == STOP) &&
          (!exit_here || current.pred_target != insn.target)) begin
        predict.redirect_valid = 1;
        predict.redirect_pc    = va(insn.target);
        predict.redirect_ftq   = current.ftq;
        predict.redirect_taken = 1;
        predict.redirect_call  = (insn.kind == CALL);
        predict.redirect_link  = va(decode_pc + 4);
        decode_redirects++;
        if (insn.kind != STOP) jal_redirects[decode_pc]++;
        predict.release_valid      = 1;
        predict.release_ftq        = current.ftq;
        predict.release_has_branch = 1;
        drop_front_end();
        return;
      end
      if (exit_here && insn.kind == PLAIN) begin
        predict.redirect_valid = 1;
        predict.redirect_pc    = va(decode_pc + 4);
        predict.redirect_ftq   = current.ftq;
        predict.redirect_taken = 0;
        predict.redirect_call  = 0;
        predict.redirect_link  = va(decode_pc + 4);
        decode_redirects++;
        predict.release_valid      = 1;
        predict.release_ftq        = current.ftq;
        predict.release_has_branch = 1;
        drop_front_end();
        return;
      end

      decode_pc = decode_pc + 4;
      if (exit_here || decode_pc >= block_end) begin
        predict.release_valid      = 1;
        predict.release_ftq        = current.ftq;
        predict.release_has_branch = block_branch;
        decoding                   = 0;
        return;
      end
    end
  endtask

  // array addresses, from an independent model of the index and tag functions
  localparam int HistoryLength[4] = '{4, 8, 16, 32};
  localparam int TaggedIndexBits = 8;
  localparam int TaggedTagBits = 8;

  function automatic bit [7:0] model_fold(bit [31:0] hist, int length);
    bit [7:0] folded = 0;
    for (int k = 0; k < length; k++) folded[k%8] ^= hist[k];
    return folded;
  endfunction

  function automatic bit [31:0] model_push(bit [31:0] hist, bit [47:0] exit_pc,
                                           bit [47:0] target_pc);
    return {
      hist[29:0], exit_pc[2] ^ target_pc[3] ^ target_pc[5], exit_pc[1] ^ target_pc[2] ^ target_pc[4]
    };
  endfunction

  int lookups_checked = 0;

  task automatic check_lookup(bit [42:0] block, bit [31:0] hist, string source);
    bit [7:0] folded;
    bit [7:0] index;
    bit [7:0] tag;
    for (int k = 0; k < 4; k++) begin
      folded = model_fold(hist, HistoryLength[k]);
      index  = block[7:0] ^ block[15:8] ^ folded;
      tag    = block[7:0] ^ {folded[6:0], folded[7]} ^ 8'(37 * k);
      if (dut.read_lookup.tagged_set[k] != index || dut.read_lookup.tagged_tag[k] != tag)
        fail($sformatf(
             "%s block %h: tagged table %0d read at set %h tag %h, expected %h %h",
             source,
             {
               block, 5'b0
             },
             k,
             dut.read_lookup.tagged_set[k],
             dut.read_lookup.tagged_tag[k],
             index,
             tag
             ));
    end
    if (dut.read_lookup.btb_set != block[6:0] || dut.read_lookup.btb_tag != block[14:7])
      fail($sformatf("%s block %h: btb address", source, {block, 5'b0}));
    if (dut.read_lookup.bimodal_set != block[8:0])
      fail($sformatf("%s block %h: bimodal address", source, {block, 5'b0}));
    folded = model_fold(hist, 16);
    if (dut.read_lookup.indirect_set != (block[6:0] ^ block[13:7] ^ folded[6:0]) ||
        dut.read_lookup.indirect_tag != (block[14:7] ^ hist[7:0]))
      fail($sformatf("%s block %h: indirect address", source, {block, 5'b0}));
    lookups_checked++;
  endtask

  initial begin
    if ($bits(dut.read_lookup.tagged_set[0]) != TaggedIndexBits)
      fail($sformatf(
           "tagged index is %0d bits, expected %0d for 256 sets",
           $bits(
               dut.read_lookup.tagged_set[0]
           ),
           TaggedIndexBits
           ));
    if ($bits(dut.read_lookup.tagged_tag[0]) != TaggedTagBits)
      fail($sformatf(
           "tagged tag is %0d bits, expected %0d",
           $bits(
               dut.read_lookup.tagged_tag[0]
           ),
           TaggedTagBits
           ));
  end

  always @(posedge clk) begin
    if (rst_n && dut.tage_read) begin
      if (dut.train_grant) begin
        check_lookup(dut.u_update.t_item.block,
                     dut.u_update.t_item.from_decode ? '0 : dut.u_update.t_item.hist, "training");
      end else begin
        check_lookup(dut.p0_pc.addr[47:5], dut.p0_hist, "lookup");
      end
    end
  end

  // front-end events
  int event_returns = 0;
  int event_return_hits = 0;
  int event_indirects = 0;
  int event_indirect_hits = 0;
  int event_gated = 0;
  int event_redirect_stalls = 0;
  always @(posedge clk) begin
    if (rst_n && resets_seen > 0) begin
      event_returns += events.return_jump;
      event_return_hits += events.return_hit;
      event_indirects += events.indirect_jump;
      event_indirect_hits += events.indirect_hit;
      event_gated += events.filter_gated;
      event_redirect_stalls += events.redirect_stall;
      if (events.return_hit && !events.return_jump) fail("return hit without a return");
      if (events.indirect_hit && !events.indirect_jump) fail("indirect hit without a jalr");
    end
  end

  // micro-btb on the alternating branch: a direction override keeps the entry
  int alt_redirects = 0;
  int alt_overrides = 0;
  int alt_invalidations = 0;
  int event_ubtb_redirects = 0;
  int event_ubtb_overrides = 0;

  always @(posedge clk) begin
    if (rst_n && resets_seen > 0) begin
      event_ubtb_redirects += events.ubtb_redirect;
      event_ubtb_overrides += events.ubtb_override;
      if (events.ubtb_redirect && dut.p1_pc.addr[47:5] == AltLoop[47:5]) alt_redirects++;
      if (events.ubtb_override && dut.p2_block == AltLoop[47:5]) alt_overrides++;
      if (dut.u_ubtb.invalidate && dut.p2_block == AltLoop[47:5]) alt_invalidations++;
    end
  end

  // history repair: the first block after a mispredict is looked up, with the tagged tables,
  // under the history of the branch's block and the branch's own outcome
  bit [31:0] record_block_hist[BRQ_DEPTH];
  bit [47:0] record_exit[BRQ_DEPTH];
  int repairs_checked = 0;

  always @(posedge clk) begin
    bit [31:0] expected;
    if (rst_n && predict.record_valid[0] && predict.record_ready[0]) begin
      record_block_hist[predict.record_idx[0]] = dut.u_ftq.entries[predict.record_ftq[0]].hist;
      record_exit[predict.record_idx[0]] = {
        dut.u_ftq.entries[predict.record_ftq[0]].pc[46:4], predict.record_offset[0], 1'b0
      };
    end
    if (rst_n && dut.started && branch.valid && branch.mispredict && branch.record_valid &&
        !flush.valid) begin
      expected = record_block_hist[branch.record];
      if (branch.taken)
        expected = model_push(expected, record_exit[branch.record], branch.target.addr);
      if (dut.p0_hist != expected)
        fail($sformatf(
             "history after the mispredict of record %0d is %h, expected %h",
             branch.record,
             dut.p0_hist,
             expected
             ));
      if (!dut.tage_read) fail("tagged tables not read for the first block after a mispredict");
      repairs_checked++;
    end
  end

  // the filter stays empty from a fence until the back end redirects fetch
  bit filter_held = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      filter_held <= 0;
    end else begin
      if (filter_held && dut.u_filter.valid != '0)
        fail("filter took a block between a fence and the next back-end redirect");
      if (fence.icache_invalidate_request || fence.sfence_request) filter_held <= 1;
      else if (dut.backend_redirect) filter_held <= 0;
    end
  end

  // array-enable monitor: a gated block never holds a branch, and gating happens
  always @(posedge clk) begin
    if (rst_n && dut.p0_launch) begin
      launches++;
      if (dut.p0_gated) begin
        gated_launches++;
        if (block_has_control(dut.p0_pc.addr))
          fail($sformatf("block %h with a branch was gated", dut.p0_pc.addr));
      end
      if (dut.p0_pc.addr >= LongLoop && dut.p0_pc.addr < LongLoop + 256) begin
        long_loop_launches++;
        if (dut.p0_gated) long_loop_gated++;
      end
    end
    if (rst_n && dut.p0_launch && dut.p0_gated && dut.btb_read) fail("btb read for a gated block");
  end

  initial begin
    bit killed;
    int flush_countdown;
    arch_pc = ResetVector;
    finished = 0;
    decoding = 0;
    flush_countdown = 5000;

    repeat (3) @(posedge clk);
    rst_n <= 1;

    while (!finished && cycle < MaxCycles) begin
      @(negedge clk);
      cycle++;

      // a reset in mid-traffic restarts the program from the reset vector
      if (cycle == ResetCycle) reset_left = 3;
      if (reset_left > 0) begin
        rst_n                  = 0;
        predict.record_valid   = 0;
        predict.redirect_valid = 0;
        predict.release_valid  = 0;
        branch.valid           = 0;
        branch.mispredict      = 0;
        branch.record_valid    = 0;
        flush.valid            = 0;
        commit.valid           = 0;
        commit.record          = 0;
        ftq.ready              = 1;
        #1;
        if (ftq.valid || predict.record_ready[0]) fail("fetch offers or takes work in reset");
        reset_left--;
        resets_seen++;
        @(posedge clk);
        if (reset_left == 0) begin
          in_flight.delete();
          commit_queue.delete();
          drop_front_end();
          trip_count.delete();
          visit_count.delete();
          call_stack.delete();
          jal_redirects.delete();
          fence_done = 0;
          sfence_done = 0;
          // statistics cover the run after the reset
          returns = 0;
          pattern_branches = 0;
          pattern_mispredicts = 0;
          bimodal_mispredicts = 0;
          return_mispredicts = 0;
          indirects = 0;
          indirect_mispredicts = 0;
          loop_mispredicts_late = 0;
          long_loop_launches = 0;
          long_loop_gated = 0;
          arch_pc = ResetVector;
          rst_n <= 1;
          walk_check = 1;
        end
        continue;
      end
      // the predictor arrays are cleared before the first block after reset
      if (walk_check && ftq.valid) begin
        walk_check = 0;
        if (ftq.pc.addr != ResetVector) fail("first block after reset is not the reset vector");
        if (!ftq.flush) fail("first block after reset does not restart the icache");
      end
      predict.record_valid            = 0;
      predict.read_valid              = 0;
      predict.redirect_valid          = 0;
      predict.release_valid           = 0;
      branch.valid                    = 0;
      branch.mispredict               = 0;
      branch.record_valid             = 0;
      flush.valid                     = 0;
      commit.valid                    = 0;
      commit.record                   = 0;
      ftq.ready                       = ($urandom_range(0, 9) != 0);

      // fence.i empties the branch-free filter, and commit flushes soon after it
      fence.icache_invalidate_request = 0;
      if (fence_check) begin
        fence_check = 0;
        if (dut.u_filter.valid != '0) fail("filter not cleared by fence.i");
        fences_seen++;
      end
      if (!fence_done && arch_pc >= LongLoop && arch_pc < LongLoop + 256 && trip_count.exists(
              LongLoop + 252
          ) && trip_count[LongLoop+252] == long_trips / 2) begin
        fence_done = 1;
        fence_check = 1;
        fence.icache_invalidate_request = 1;
        flush_countdown = 8;
      end

      // and so does sfence.vma
      fence.sfence_request = 0;
      if (sfence_check) begin
        sfence_check = 0;
        if (dut.u_filter.valid != '0) fail("filter not cleared by sfence.vma");
        sfences_seen++;
      end
      if (!sfence_done && arch_pc >= LongLoop && arch_pc < LongLoop + 256 && trip_count.exists(
              LongLoop + 252
          ) && trip_count[LongLoop+252] == long_trips / 4) begin
        sfence_done = 1;
        sfence_check = 1;
        fence.sfence_request = 1;
        flush_countdown = 8;
      end

      // commit one resolved record a cycle
      if (commit_queue.size() > 0) begin
        void'(commit_queue.pop_front());
        commit.valid[0]  = 1;
        commit.record[0] = 1;
      end

      // an occasional flush from commit, with nothing resolved in between
      flush_countdown--;
      if (flush_countdown <= 0 && commit_queue.size() == 0 && in_flight.size() > 0 &&
          in_flight[0].pc == arch_pc && in_flight[0].ready_at <= cycle && !commit.valid[0]) begin
        flush.valid = 1;
        flush.pc    = va(arch_pc);
        flush_countdown = 3000 + $urandom_range(0, 2000);
        in_flight.delete();
        drop_front_end();
        killed = 1;
      end else begin
        back_end(killed);
      end
      if (!killed) decode_step();
      // the prediction is read as the packet leaves the icache, a cycle before decode uses it
      foreach (icache_pipe[i]) begin
        if (icache_pipe[i].ready_at == cycle + 1) begin
          predict.read_ftq   = icache_pipe[i].ftq;
          predict.read_valid = 1;
          #1;
          icache_pipe[i].pred_taken  = predict.pred_taken;
          icache_pipe[i].pred_offset = predict.pred_offset;
          icache_pipe[i].pred_target = predict.pred_target.addr;
          break;
        end
      end
      #1;

      // blocks leaving the ftq
      if (ftq.valid && ftq.ready) begin
        if (ftq.flush) drop_front_end();
        icache_pipe.push_back('{pc: ftq.pc.addr, ftq: ftq.ftq, ready_at: cycle + 3,
                              pred_taken: 0, pred_offset: 0, pred_target: 0});
      end else if (ftq.flush) begin
        drop_front_end();
      end
      if (arch_pc >= LoopStart && arch_pc < LoopStart + 32 && trip_count.exists(
              LoopStart + 28
          ) && trip_count[LoopStart+28] > 20) begin
        if (dut.space_ok) begin
          loop_cycles++;
          if (dut.p2_live) loop_blocks++;
        end
        // a block launched two cycles ago is in p2 now unless a taken exit squashed it in p1
        if (launched[1]) begin
          loop_near_cycles++;
          if (dut.p2_live) loop_near_blocks++;
        end
        if (dut.p2_live) loop_all_blocks++;
        loop_ubtb_redirects += events.ubtb_redirect;
        loop_ubtb_overrides += events.ubtb_override;
      end
      if (arch_pc >= TwoBlockLoop && arch_pc < TwoBlockLoop + 64 && trip_count.exists(
              TwoBlockLoop + 60
          ) && trip_count[TwoBlockLoop+60] > 20 && launched[1]) begin
        two_block_cycles++;
        if (dut.p2_live) two_block_blocks++;
      end
      @(posedge clk);
    end

    $display("cycles %0d, retired %0d, mispredicts %0d, decode redirects %0d", cycle, retired,
             mispredicts, decode_redirects);
    $display("loop: late mispredicts %0d, blocks per cycle %0.2f", loop_mispredicts_late,
             real'(loop_blocks) / real'(loop_cycles));
    $display("returns %0d, return mispredicts %0d", returns, return_mispredicts);
    $display("pattern branches %0d, mispredicts %0d, a two-bit counter per branch %0d",
             pattern_branches, pattern_mispredicts, bimodal_mispredicts);
    $display("launches %0d, gated %0d; long loop launches %0d, gated %0d", launches,
             gated_launches, long_loop_launches, long_loop_gated);

    if (!finished) fail("program did not finish");
    if (resets_seen == 0) fail("no reset in mid-traffic");
    if (fences_seen == 0) fail("fence.i never reached the filter");
    if (sfences_seen == 0) fail("sfence.vma never reached the filter");
    if (loop_mispredicts_late > 1) fail("taken loop branch mispredicted after training");
    if (real'(loop_blocks) / real'(loop_cycles) < 0.45)
      fail("taken loop runs slower than a block every two cycles");
    $display("loop of one block: blocks per cycle %0.2f after two launches",
             real'(loop_near_blocks) / real'(loop_near_cycles));
    if (loop_near_cycles == 0 || real'(loop_near_blocks) / real'(loop_near_cycles) < 0.95)
      fail("loop of one block runs slower than a block a cycle");
    if (loop_ubtb_redirects < loop_all_blocks * 9 / 10 || loop_ubtb_overrides > 2)
      fail($sformatf(
           "loop of one block: %0d micro-btb redirects and %0d overrides for %0d blocks",
           loop_ubtb_redirects,
           loop_ubtb_overrides,
           loop_all_blocks
           ));
    $display("loop of two blocks: blocks per cycle %0.2f",
             real'(two_block_blocks) / real'(two_block_cycles));
    if (two_block_cycles == 0 || real'(two_block_blocks) / real'(two_block_cycles) < 0.95)
      fail("loop of two blocks runs slower than a block a cycle");
    $display("micro-btb events: redirects %0d, overrides %0d", event_ubtb_redirects,
             event_ubtb_overrides);
    $display("alternating branch: micro-btb redirects %0d, overrides %0d, invalidations %0d",
             alt_redirects, alt_overrides, alt_invalidations);
    if (alt_redirects == 0) fail("the alternating branch's micro-btb entry never redirected");
    if (alt_invalidations != 0) fail("a direction override invalidated a micro-btb entry");
    if (return_mispredicts > (Depth - RAS_DEPTH + 2) * call_rounds + Depth)
      fail("return stack missed more returns than its depth explains");
    foreach (jal_redirects[pc]) begin
      if (jal_redirects[pc] > 2)
        fail($sformatf("jump at %h redirected by decode %0d times", pc, jal_redirects[pc]));
    end
    if (pattern_mispredicts >= bimodal_mispredicts)
      fail("direction predictor no better than a two-bit counter per branch");
    if (long_loop_gated < long_loop_launches / 2) fail("branch-free blocks were not gated");
    $display("array lookups checked %0d, history repairs checked %0d", lookups_checked,
             repairs_checked);
    if (lookups_checked == 0 || repairs_checked == 0) fail("no lookup or repair was checked");

    // records train after commit, so the last few can be missing from the events
    $display(
        "events: returns %0d, hits %0d; indirect jumps %0d, hits %0d; gated %0d; redirect stalls %0d",
        event_returns, event_return_hits, event_indirects, event_indirect_hits, event_gated,
        event_redirect_stalls);
    if (event_returns > returns || event_returns + 8 < returns)
      fail("return events do not match the returns retired");
    if (event_return_hits > returns - return_mispredicts ||
        event_return_hits + 8 < returns - return_mispredicts)
      fail("return-hit events do not match the returns predicted");
    if (event_indirects > indirects || event_indirects + 8 < indirects)
      fail("indirect-jump events do not match the jumps retired");
    if (event_indirect_hits > indirects - indirect_mispredicts ||
        event_indirect_hits + 8 < indirects - indirect_mispredicts)
      fail("indirect-hit events do not match the jumps predicted");
    if (event_gated == 0 || event_gated > gated_launches) fail("gated-block events out of range");
    if (event_redirect_stalls < mispredicts) fail("too few redirect-stall cycles");
    if (errors == 0) $display("PASS tb_fetch");
    else $fatal(1, "FAIL tb_fetch: %0d errors", errors);
    $finish;
  end

endmodule
