/* verilator coverage_off */
// clocked processes update shared state in order, as testbench code does
/* verilator lint_off BLKSEQ */
// decoders look at some fields of the instruction only
/* verilator lint_off UNUSEDSIGNAL */
module dgf_tb_commit_monitor
  import dgf_tb_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
           dgf_retire_if.monitor        retire,
    input  logic                 [63:0] reset_pc,
    input  logic                        meip,
    input  logic                        seip,
    input  logic                        msip,
    input  logic                        mtip,
    output longint unsigned             instret,
    output longint unsigned             last_retire
);

  localparam int Slots = 4;

  // an interrupt line counts as the source of a trap this long after it fell
  localparam longint unsigned IrqWindow = 64;

  localparam logic [11:0] CsrTime = 12'hc01;
  localparam logic [11:0] CsrSip = 12'h144;
  localparam logic [11:0] CsrMip = 12'h344;
  localparam logic [11:0] CsrMbuserr = 12'h7c0;
  localparam longint unsigned WriteErrorDelay = 32;
  localparam logic [6:0] CsrCounters = 7'b1011000;

  // cycles the reserved line is held from eviction after its LR commits
  localparam longint unsigned HoldCycles = 128;

  typedef struct {
    longint unsigned pc;
    int unsigned     insn;
    int              trap;
    longint unsigned cause;
    longint unsigned tval;
    int              rd_valid;
    int              rd_fp;
    int              rd;
    longint unsigned rd_value;
    int              mem_valid;
    longint unsigned mem_paddr;
    longint unsigned mem_data;
    int              mem_size;
    int              nondet;
    longint unsigned next_pc;
  } commit_t;

  typedef struct {
    bit          valid;
    bit          fp;
    int          index;
    logic [63:0] value;
  } write_t;

  logic            [63:0] expected_pc;
  bit                     expected_pc_known;
  longint unsigned        line_high         [4];
  longint unsigned        line_low          [4];
  longint unsigned        time_seen;

  // latest committed LR with no SC, trap or interrupt since
  bit                     reservation_held;
  longint unsigned        reservation_cycle;

  function automatic void step(output commit_t commit);
    int status;
    status = dgf_ref_step(
        commit.pc,
        commit.insn,
        commit.trap,
        commit.cause,
        commit.tval,
        commit.rd_valid,
        commit.rd_fp,
        commit.rd,
        commit.rd_value,
        commit.mem_valid,
        commit.mem_paddr,
        commit.mem_data,
        commit.mem_size,
        commit.nondet,
        commit.next_pc
    );
    if (status != 0) fail($sformatf("reference model step failed with status %0d", status));
  endfunction

  function automatic void mismatch(int slot, string what, logic [63:0] expected, logic [63:0] seen);
    string where;
    if (failed) return;
    where = slot < 0 ? "trap report" : $sformatf("retire slot %0d", slot);
    $display("tb: MISMATCH %s cycle %0d %s: %s", program_name, cycle, where, what);
    $display("tb:   expected %016h", expected);
    $display("tb:   seen     %016h", seen);
    if (slot >= 0) begin
      $display("tb:   core pc %016h insn %08h%s", retire.pc[slot], retire.insn[slot],
               retire.fused[slot] ? $sformatf(" fused with pc %016h insn %08h",
                                              retire.insn2_pc[slot], retire.insn2[slot]) : "");
    end else begin
      $display("tb:   core epc %016h insn %08h cause %016h tval %016h", retire.trap_epc,
               retire.trap_insn, retire.trap_cause, retire.trap_tval);
    end
    fail($sformatf("retire mismatch in %s: %s", where, what));
  endfunction

  function automatic void expect_equal(int slot, string what, logic [63:0] expected,
                                       logic [63:0] seen);
    if (expected !== seen) mismatch(slot, what, expected, seen);
  endfunction

  function automatic logic [31:0] parcel(logic [31:0] insn);
    return insn[1:0] == 2'b11 ? insn : {16'h0, insn[15:0]};
  endfunction

  // loads: byte count, sign extension, fp destination
  function automatic bit load_shape(logic [31:0] insn, output int bytes, output bit signed_load,
                                    output bit fp);
    signed_load = 1'b0;
    fp = 1'b0;
    bytes = 0;
    if (insn[1:0] == 2'b11) begin
      if (insn[6:0] == 7'b0000011) begin
        bytes = 1 << insn[13:12];
        signed_load = !insn[14];
        return insn[14:12] != 3'b111;
      end
      if (insn[6:0] == 7'b0000111 && (insn[14:12] == 3'b010 || insn[14:12] == 3'b011)) begin
        bytes = insn[14:12] == 3'b010 ? 4 : 8;
        fp = 1'b1;
        return 1'b1;
      end
      return 1'b0;
    end
    case ({
      insn[1:0], insn[15:13]
    })
      5'b00_010, 5'b10_010: begin
        bytes = 4;
        signed_load = 1'b1;
        return 1'b1;
      end
      5'b00_011, 5'b10_011: begin
        bytes = 8;
        return 1'b1;
      end
      5'b00_001, 5'b10_001: begin
        bytes = 8;
        fp = 1'b1;
        return 1'b1;
      end
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [63:0] extend(logic [63:0] data, int bytes, bit signed_load, bit fp);
    logic [63:0] value;
    value = data & size_mask(bytes);
    if (fp && bytes == 4) return {32'hffff_ffff, value[31:0]};
    if (signed_load && bytes < 8 && value[bytes*8-1]) value |= ~size_mask(bytes);
    return value;
  endfunction

  // data an uncached read returned must reach the next retiring instruction, a load
  function automatic void check_io_load(int slot, logic [31:0] insn, bit fused, logic rd_valid,
                                        logic rd_fp, logic [4:0] rd, logic [63:0] rd_value);
    io_access_t access;
    int bytes;
    bit signed_load;
    bit fp;
    if (io_reads.size() == 0 || io_reads[0].cycle >= cycle) return;
    access = io_reads.pop_front();
    if (fused || !load_shape(insn, bytes, signed_load, fp)) begin
      mismatch(
          slot, $sformatf(
          "uncached read of %010h returned data, but the next retirement is no load", access.addr),
          64'(access.addr), 64'(insn));
      return;
    end
    if (access.resp != RespOkay) begin
      mismatch(slot, "load retired although its uncached read returned an error", 64'(access.resp),
               0);
      return;
    end
    expect_equal(slot, $sformatf("uncached load size from %010h", access.addr), 64'(bytes),
                 64'(access.size));
    if (rd_valid && (rd_fp || rd != 0)) begin
      expect_equal(slot, $sformatf("uncached load value from %010h", access.addr), extend(
                   access.data, bytes, signed_load, fp), rd_value);
    end
  endfunction

  function automatic bit is_csr_access(logic [31:0] insn, logic [11:0] csr);
    return insn[6:0] == 7'b1110011 && insn[14:12] != 3'b000 && insn[14:12] != 3'b100 &&
           insn[31:20] == csr;
  endfunction

  function automatic bit is_lr(logic [31:0] insn);
    return insn[6:0] == 7'h2f && insn[31:27] == 5'h02;
  endfunction

  function automatic bit is_sc(logic [31:0] insn);
    return insn[6:0] == 7'h2f && insn[31:27] == 5'h03;
  endfunction

  // The D-cache evicts into the L2 inside the core, so no eviction of the reserved line shows at
  // the ports. The hold is counted here from the LR's commit cycle. The core counts it from the
  // LR's read in the D-cache, before the commit, and a refill that evicts the line in that cycle
  // ends the reservation, so an SC failed by either is reported here although the core may fail it.
  function automatic bit sc_may_fail();
    return !reservation_held || cycle - reservation_cycle >= HoldCycles;
  endfunction

  function automatic bit is_time_read(logic [31:0] insn);
    return is_csr_access(insn, CsrTime);
  endfunction

  // removes a failed fill of the line of addr, if there is one
  function automatic bit take_fill_error(logic [39:0] addr);
    foreach (fill_errors[i]) begin
      if (fill_errors[i][39:6] == addr[39:6]) begin
        fill_errors.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A fill error needed only by a committed store is seen by the core alone. When the core
  // reads such a record, the model takes it too, provided the bus failed a fill of that line
  // (and another fill for an overflow). Any other difference is left to the comparison.
  function automatic void sync_store_fill(logic [63:0] seen);
    logic [63:0] model;
    bit store_fill;
    model = dgf_ref_read_csr(int'(CsrMbuserr));
    store_fill = seen[63] && seen[62:60] == 3'(BusErrorStoreFill) && seen[58:40] == '0 &&
        seen[5:0] == '0;
    if (!model[63] && store_fill && take_fill_error(seen[39:0])) begin
      dgf_ref_set_buserr(BusErrorStoreFill, 64'(seen[39:0]));
      model = dgf_ref_read_csr(int'(CsrMbuserr));
    end
    if (model[63] && !model[59] && seen == (model | 64'd1 << 59) && fill_errors.size() != 0) begin
      void'(fill_errors.pop_front());
      dgf_ref_set_buserr(BusErrorStoreFill, 0);
    end
  endfunction

  // The core records a write error some cycles after the bus answers it. A record reaches the
  // model once it is that old, or earlier when a read of mbuserr shows the core already holds it.
  // A CSR instruction swaps mbuserr atomically, so an error that arrives between its read and its
  // write must be in the register after the write, recorded with VALID even when VALID was set at
  // the read. The model then takes the record after the step, either when the written value
  // shows it or once it is old enough, and a later read that lacks it is a mismatch.
  function automatic void apply_write_errors(bit have_seen, logic [63:0] seen);
    logic [63:0] model;
    while (write_errors.size() != 0) begin
      model = dgf_ref_read_csr(int'(CsrMbuserr));
      if (!(cycle - write_errors[0].cycle >= WriteErrorDelay) && !(have_seen && seen != model &&
          seen[63])) begin
        break;
      end
      dgf_ref_set_buserr(write_errors[0].kind, 64'(write_errors[0].addr));
      void'(write_errors.pop_front());
    end
  endfunction

  // interrupt pending bits as the core may have seen them
  function automatic logic [63:0] pending_lines();
    logic [63:0] mip;
    mip = '0;
    mip[CauseMachineSoftware] = msip;
    mip[CauseMachineTimer] = mtip;
    mip[CauseSupervisorExternal] = seip;
    mip[CauseMachineExternal] = meip;
    return mip;
  endfunction

  function automatic bit line_recent(int line);
    return line_high[line] != 0 && cycle - line_high[line] <= IrqWindow;
  endfunction

  function automatic bit line_low_recent(int line);
    return line_low[line] != 0 && cycle - line_low[line] <= IrqWindow;
  endfunction

  function automatic bit reads_pending_bits(logic [31:0] insn);
    return insn[6:0] == 7'b1110011 && insn[14:12] != 3'b000 && insn[14:12] != 3'b100 &&
           (insn[31:20] == CsrMip || insn[31:20] == CsrSip);
  endfunction

  // the core reads mip a few cycles before it retires, through the synchronizer, so a line
  // bit may differ from the model's if the line held the core's value within the window
  function automatic bit lines_explain(logic [31:0] insn, logic [63:0] expected, logic [63:0] seen);
    int bits[4];
    logic [63:0] software;
    logic [63:0] differ;
    if (!reads_pending_bits(insn)) return 1'b0;
    bits = '{
        CauseMachineSoftware,
        CauseMachineTimer,
        CauseMachineExternal,
        CauseSupervisorExternal
    };
    differ = expected ^ seen;
    dgf_ref_set_mip(0);
    software = dgf_ref_read_csr(int'(CsrMip));
    dgf_ref_set_mip(pending_lines());
    for (int line = 0; line < 4; line++) begin
      if (differ[bits[line]]) begin
        if (seen[bits[line]] && !line_recent(line)) return 1'b0;
        if (!seen[bits[line]] && (software[bits[line]] || !line_low_recent(line))) return 1'b0;
        differ[bits[line]] = 1'b0;
      end
    end
    return differ == '0;
  endfunction

  function automatic void check_slot(int slot);
    commit_t first;
    commit_t second;
    write_t expected;
    write_t seen;
    bit fused;
    bit nondet;
    bit store_valid;
    logic [63:0] store_paddr;
    logic [63:0] store_data;
    int store_size;
    bit sc_failed;

    fused = retire.fused[slot];
    if (retire.rd_valid[slot] && !retire.rd_fp[slot] && retire.rd[slot] != 0 && !fused) begin
      if (is_csr_access(retire.insn[slot], CsrMbuserr)) begin
        apply_write_errors(1'b1, retire.rd_value[slot]);
        sync_store_fill(retire.rd_value[slot]);
      end
    end
    // a failed SC past the hold may follow an eviction the model cannot see
    sc_failed = !fused && is_sc(retire.insn[slot]) && !retire.store_valid[slot];
    if (sc_failed && sc_may_fail()) dgf_ref_drop_reservation();
    step(first);
    if (first.trap != 0) begin
      mismatch(slot, $sformatf("model traps with cause %0d where the core retires", first.cause),
               first.cause, 0);
      return;
    end
    expect_equal(slot, "pc", first.pc, retire.pc[slot]);
    expect_equal(slot, "instruction", 64'(parcel(first.insn)), 64'(parcel(retire.insn[slot])));
    if (expected_pc_known)
      expect_equal(slot, "pc after the previous instruction", expected_pc, first.pc);

    // reservation
    if (sc_failed && first.mem_valid != 0) begin
      mismatch(slot, $sformatf(
               "SC failed %0d cycles after the LR of cycle %0d, with no trap since",
               cycle - reservation_cycle,
               reservation_cycle
               ), 64'd0, 64'd1);
      return;
    end
    if (!fused && is_lr(retire.insn[slot])) begin
      reservation_held  = 1'b1;
      reservation_cycle = cycle;
    end
    if (!fused && is_sc(retire.insn[slot])) reservation_held = 1'b0;

    expected = '{
        first.rd_valid != 0 && (first.rd_fp != 0 || first.rd != 0),
        first.rd_fp != 0,
        first.rd,
        first.rd_value
    };
    nondet = first.nondet != 0;
    store_valid = first.mem_valid != 0;
    store_paddr = first.mem_paddr;
    store_data = first.mem_data;
    store_size = first.mem_size;
    expected_pc = first.next_pc;

    // second half of a fused pair; the register shows the state after both
    if (fused) begin
      step(second);
      if (second.trap != 0) begin
        mismatch(slot, $sformatf(
                 "model traps in the second half of a fused pair with cause %0d", second.cause),
                 second.cause, 0);
        return;
      end
      expect_equal(slot, "second pc of fused pair", second.pc, retire.insn2_pc[slot]);
      expect_equal(slot, "second instruction of fused pair", 64'(parcel(second.insn)), 64'(parcel(
                   retire.insn2[slot])));
      if (second.rd_valid != 0 && (second.rd_fp != 0 || second.rd != 0)) begin
        expected = '{1'b1, second.rd_fp != 0, second.rd, second.rd_value};
      end
      nondet = nondet || second.nondet != 0;
      if (second.mem_valid != 0) begin
        store_valid = 1'b1;
        store_paddr = second.mem_paddr;
        store_data  = second.mem_data;
        store_size  = second.mem_size;
      end
      expected_pc = second.next_pc;
    end
    expected_pc_known = 1'b1;

    check_io_load(slot, retire.insn[slot], fused, retire.rd_valid[slot], retire.rd_fp[slot],
                  retire.rd[slot], retire.rd_value[slot]);

    // register write
    seen = '{
        retire.rd_valid[slot] && (retire.rd_fp[slot] || retire.rd[slot] != 0),
        retire.rd_fp[slot],
        int'(retire.rd[slot]),
        retire.rd_value[slot]
    };
    expect_equal(slot, "register write", 64'(expected.valid), 64'(seen.valid));
    if (expected.valid && seen.valid) begin
      expect_equal(slot, "destination is fp", 64'(expected.fp), 64'(seen.fp));
      expect_equal(slot, "destination register", 64'(expected.index), 64'(seen.index));
      if (nondet) begin
        dgf_ref_set_rd(seen.value);
        if (is_time_read(retire.insn[slot])) begin
          if (seen.value > mtime || seen.value < time_seen) begin
            mismatch(slot, $sformatf("time read outside [%0d, %0d]", time_seen, mtime), mtime,
                     seen.value);
          end
          time_seen = seen.value;
        end
      end else if (lines_explain(retire.insn[slot], expected.value, seen.value)) begin
        dgf_ref_set_rd(seen.value);
      end else begin
        expect_equal(slot, $sformatf("value of %s%0d%s", expected.fp ? "f" : "x", expected.index,
                                     is_csr_access(retire.insn[slot], CsrMbuserr) ?
                                         " read from mbuserr" : ""), expected.value, seen.value);
      end
    end

    // memory write
    expect_equal(slot, "store", 64'(store_valid), 64'(retire.store_valid[slot]));
    if (store_valid && retire.store_valid[slot]) begin
      expect_equal(slot, "store address", store_paddr, 64'(retire.store_paddr[slot]));
      expect_equal(slot, "store size", 64'(store_size), 64'(retire.store_size[slot]));
      expect_equal(slot, "store data", store_data & size_mask(store_size),
                   retire.store_data[slot] & size_mask(store_size));
      if (!in_main(retire.store_paddr[slot])) begin
        io_stores.push_back('{cycle, retire.store_paddr[slot], store_size,
                            retire.store_data[slot] & size_mask(store_size)});
      end
    end

    // csr write; counters and pending bits move under the model's feet
    if (retire.csr_valid[slot] && retire.csr_addr[slot] == CsrMbuserr) begin
      apply_write_errors(1'b1, retire.csr_value[slot]);
    end
    if (retire.csr_valid[slot] && retire.csr_addr[slot] != CsrMip &&
        retire.csr_addr[slot] != CsrSip && retire.csr_addr[slot][11:5] != CsrCounters) begin
      expect_equal(slot, $sformatf("csr %03h written", retire.csr_addr[slot]), dgf_ref_read_csr(
                   int'(retire.csr_addr[slot])), retire.csr_value[slot]);
    end

    instret += fused ? 2 : 1;
  endfunction

  function automatic void check_interrupt();
    logic [62:0] code;
    bit plausible;
    code = retire.trap_cause[62:0];
    case (code)
      63'(CauseMachineSoftware): plausible = line_recent(0);
      63'(CauseMachineTimer): plausible = line_recent(1);
      63'(CauseMachineExternal): plausible = line_recent(2);
      63'(CauseSupervisorExternal), 63'(CauseSupervisorSoftware), 63'(CauseSupervisorTimer):
      plausible = 1'b1;
      63'(CauseBusError): plausible = bus_error_seen;
      default: plausible = 1'b0;
    endcase
    if (!plausible) begin
      mismatch(-1, $sformatf("interrupt %0d taken with no source", code), 0, retire.trap_cause);
      return;
    end
    if (io_reads.size() != 0 && io_reads[0].cycle < cycle) begin
      mismatch(-1, "interrupt taken while an uncached load held its data", 0, retire.trap_cause);
      return;
    end
    if (expected_pc_known) expect_equal(-1, "interrupted pc", expected_pc, retire.trap_epc);

    // the core may act on a line that has dropped since, so the model is shown it
    dgf_ref_set_mip(pending_lines() | (code < 63'd16 ? 64'd1 << code : 64'd0));
    if (dgf_ref_interrupt({1'b1, code}) != 0) begin
      mismatch(-1, $sformatf("model refuses interrupt %0d", code), 0, retire.trap_cause);
    end
    dgf_ref_set_mip(pending_lines());
    expected_pc_known = 1'b0;
  endfunction

  // an access fault on a line whose fill the bus failed is applied to the model, which has
  // no bus errors of its own
  function automatic bit check_fill_fault();
    if (retire.trap_cause != 64'(CauseFetchAccessFault) &&
        retire.trap_cause != 64'(CauseLoadAccessFault) &&
        retire.trap_cause != 64'(CauseStoreAccessFault)) begin
      return 1'b0;
    end
    if (!take_fill_error(retire.trap_tval[39:0])) return 1'b0;
    if (expected_pc_known) expect_equal(-1, "faulting pc", expected_pc, retire.trap_epc);
    if (dgf_ref_exception(retire.trap_cause, retire.trap_tval) != 0) begin
      mismatch(-1, "model refuses the fault of a failed fill", 0, retire.trap_cause);
    end
    expected_pc_known = 1'b0;
    return 1'b1;
  endfunction

  function automatic void check_exception();
    commit_t commit;
    io_access_t access;
    if (check_fill_fault()) return;
    step(commit);
    if (commit.trap == 0) begin
      mismatch(-1, "core traps where the model retires", commit.pc, retire.trap_epc);
      return;
    end
    expect_equal(-1, "trap pc", commit.pc, retire.trap_epc);
    expect_equal(-1, "trap cause", commit.cause, retire.trap_cause);
    expect_equal(-1, "trap value", commit.tval, retire.trap_tval);
    if (commit.cause != 1 && commit.cause != 12) begin
      expect_equal(-1, "trapping instruction", 64'(parcel(commit.insn)), 64'(parcel(retire.trap_insn
                   )));
    end
    if (io_reads.size() != 0 && io_reads[0].cycle < cycle) begin
      access = io_reads.pop_front();
      if (commit.cause != 64'(CauseLoadAccessFault) || access.resp == RespOkay) begin
        mismatch(-1, $sformatf(
                 "uncached read of %010h returned data, but the next trap is cause %0d",
                 access.addr,
                 commit.cause
                 ), 64'(access.resp), commit.cause);
      end
    end
    expected_pc = commit.next_pc;
    expected_pc_known = 1'b1;
  endfunction

  bit trace_on;
  initial trace_on = $test$plusargs("trace");

  always @(posedge clk) begin
    if (!rst_n) begin
      expected_pc = reset_pc;
      expected_pc_known = 1'b1;
      instret = 0;
      last_retire = cycle;
      time_seen = 0;
      reservation_held = 1'b0;
      foreach (line_high[i]) line_high[i] = 0;
      foreach (line_low[i]) line_low[i] = 0;
    end else begin
      if (msip) line_high[0] = cycle;
      else line_low[0] = cycle;
      if (mtip) line_high[1] = cycle;
      else line_low[1] = cycle;
      if (meip) line_high[2] = cycle;
      else line_low[2] = cycle;
      if (seip) line_high[3] = cycle;
      else line_low[3] = cycle;
      apply_write_errors(1'b0, '0);
      dgf_ref_set_time(mtime);
      dgf_ref_set_mip(pending_lines());
      if ($isunknown({retire.valid, retire.trap_valid})) begin
        fail("retire valid is unknown");
      end else if (!failed) begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (retire.valid[slot] && trace_on) begin
            $display("trace %0d slot %0d pc %016h insn %08h%s%s%s", cycle, slot, retire.pc[slot],
                     retire.insn[slot], retire.fused[slot] ? " fused" : "",
                     retire.rd_valid[slot] ? $sformatf(" %s%0d %016h", retire.rd_fp[slot] ? "f" : "x",
                                                      retire.rd[slot], retire.rd_value[slot]) : "",
                     retire.csr_valid[slot] ? $sformatf(" csr %03h %016h", retire.csr_addr[slot],
                                                       retire.csr_value[slot]) : "");
          end
          if (retire.valid[slot] && !failed) check_slot(slot);
        end
        if (retire.trap_valid && !failed) begin
          if (retire.trap_interrupt) check_interrupt();
          else check_exception();
          reservation_held = 1'b0;
        end
        if (retire.valid != '0 || retire.trap_valid) last_retire = cycle;
      end
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on BLKSEQ */
/* verilator coverage_on */
