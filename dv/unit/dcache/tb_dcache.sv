/* verilator coverage_off */
// testbench state is updated in order on the falling edge, as testbench code does
/* verilator lint_off BLKSEQ */
module tb_dcache;
  import dgf_pkg::*;

  localparam int Cycles = 30000;
  localparam logic [PADDR_W-1:0] MainBase = 40'h00_8000_0000;
  localparam logic [PADDR_W-1:0] DeviceBase = 40'h00_1000_1000;
  localparam int Tags = 12;
  localparam int UsedSets = 4;
  localparam int FragileTag = 11;
  localparam int DeviceWords = 4;
  localparam int LineGap = 4;
  // eight ways of a valid bit and a 28-bit tag, as the memory chapter gives the tag row
  localparam int TagRowBits = 8 * (1 + 28);

  typedef logic [PADDR_W-1:6] line_t;
  typedef logic [PADDR_W-1:3] word_t;
  typedef logic [LINE_BYTES*8-1:0] line_data_t;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  dgf_dcache_if lsu ();
  dgf_ptw_if ptw ();
  dgf_mem_if mem ();
  dgf_fence_if fence ();
  dgf_buserr_if buserr ();
  dgf_event_if events ();

  dgf_dcache dut (
      .clk   (clk),
      .rst_n (rst_n),
      .lsu   (lsu.dcache),
      .ptw   (ptw.dcache),
      .mem   (mem.l1),
      .fence (fence.dcache),
      .buserr(buserr.source),
      .events(events.dcache)
  );

  int errors = 0;
  longint unsigned cycle = 0;
  int unsigned seed;
  bit debug;
  bit quiet;
  bit directed = 1'b1;
  int reset_left;

  task automatic fail(string text);
    errors++;
    $error("tb_dcache: cycle %0d: %s", cycle, text);
  endtask

  function automatic bit chance(int permille);
    return ($urandom % 1000) < permille;
  endfunction

  // memory behind the l2 model, and the image every access must see
  line_data_t memory[line_t];
  logic [63:0] reference[word_t];
  logic [63:0] device[int];
  logic [63:0] device_expected[int];

  function automatic logic [63:0] initial_word(word_t word);
    return {word[34:3], 8'hc3, 24'(word)};
  endfunction

  function automatic line_data_t memory_line(line_t line);
    line_data_t data;
    if (memory.exists(line)) return memory[line];
    for (int w = 0; w < 8; w++) data[w*64+:64] = initial_word({line, 3'(w)});
    return data;
  endfunction

  function automatic logic [63:0] expected_word(word_t word);
    return reference.exists(word) ? reference[word] : initial_word(word);
  endfunction

  function automatic word_t pick_word(bit narrow);
    int tag = narrow ? ($urandom % 3) : ($urandom % Tags);
    int set = narrow ? ($urandom % 2) : ($urandom % UsedSets);
    int word = narrow ? ($urandom % 4) : ($urandom % 8);
    return word_t'((MainBase + paddr_t'(tag * 4096 + set * 64 + word * 8)) >> 3);
  endfunction

  function automatic bit fragile(line_t line);
    return ((line - line_t'(MainBase >> 6)) >> 6) == FragileTag;
  endfunction

  // l2 model: random latency and back-pressure, line responses four cycles apart
  typedef struct {
    mem_kind_e kind;
    logic [L2_REQ_ID_W-1:0] id;
    line_t line;
    paddr_t addr;
    longint unsigned due;
  } l2_request_t;

  l2_request_t l2_pending[$];
  longint unsigned last_line_response;
  bit mshr_open[16];
  bit line_fill_open[line_t];
  bit writeback_open[line_t];
  int fill_errors[line_t];
  int fill_error_permille = 300;
  bit force_error;
  line_t force_error_line;
  int writeback_delay;
  int writebacks[line_t];

  task automatic l2_model();
    mem.resp_valid = 1'b0;
    begin
      int pick = -1;
      foreach (l2_pending[i]) begin
        if (pick < 0 && l2_pending[i].due <= cycle &&
            (l2_pending[i].kind != MEM_READ_LINE || cycle >= last_line_response + LineGap)) begin
          pick = i;
        end
      end
      if (pick >= 0 && !chance(100)) begin
        l2_request_t request = l2_pending[pick];
        l2_pending.delete(pick);
        mem.resp_valid = 1'b1;
        mem.resp_kind = request.kind;
        mem.resp_id = request.id;
        mem.resp_error = 1'b0;
        mem.resp_data = '0;
        case (request.kind)
          MEM_READ_LINE: begin
            last_line_response = cycle;
            mshr_open[request.id] = 1'b0;
            line_fill_open.delete(request.line);
            mem.resp_data = memory_line(request.line);
            if ((force_error && request.line == force_error_line) || (fragile(
                    request.line
                ) && chance(
                    fill_error_permille
                ))) begin
              force_error = 1'b0;
              mem.resp_error = 1'b1;
              fill_errors[request.line] = fill_errors.exists(request.line) ?
                  fill_errors[request.line] + 1 : 1;
            end
          end
          MEM_WRITE_LINE: begin
            writeback_open.delete(request.line);
            writebacks[request.line] = writebacks.exists(request.line) ?
                writebacks[request.line] + 1 : 1;
          end
          MEM_READ_IO: begin
            int word = int'((request.addr - DeviceBase) >> 3);
            mem.resp_data = {8{device.exists(word) ? device[word] : 64'd0}};
          end
          default: ;
        endcase
      end
    end

    if (debug && mem.resp_valid)
      $display(
          "%0d: l2 resp %s id %0d err %0d", cycle, mem.resp_kind.name(), mem.resp_id, mem.resp_error
      );
    mem.req_ready = !chance(200);
    if (debug && mem.req_valid && mem.req_ready)
      $display(
          "%0d: l2 req %s id %0d addr %h", cycle, mem.req_kind.name(), mem.req_id, mem.req_addr
      );
    if (mem.req_valid && mem.req_ready) begin
      l2_request_t request;
      request.kind = mem.req_kind;
      request.id = mem.req_id;
      request.line = mem.req_addr[PADDR_W-1:6];
      request.addr = mem.req_addr;
      request.due = cycle + 2 + ($urandom % 25) +
          ((mem.req_kind == MEM_WRITE_LINE) ? writeback_delay : 0);
      case (mem.req_kind)
        MEM_READ_LINE: begin
          if (mshr_open[mem.req_id]) fail("line request on an mshr already waiting");
          if (line_fill_open.exists(request.line)) fail("second fill of one line");
          if (writeback_open.exists(request.line))
            fail("fill sent before the write-back was answered");
          if (mem.req_addr[5:0] != 0) fail("unaligned line request");
          mshr_open[mem.req_id] = 1'b1;
          line_fill_open[request.line] = 1'b1;
        end
        MEM_WRITE_LINE: begin
          if (line_fill_open.exists(request.line)) fail("write-back of a line being filled");
          writeback_open[request.line] = 1'b1;
          memory[request.line] = mem.req_data;
        end
        MEM_WRITE_IO: begin
          int word = int'((mem.req_addr - DeviceBase) >> 3);
          logic [63:0] value = device.exists(word) ? device[word] : 64'd0;
          for (int b = 0; b < 8; b++) begin
            if (mem.req_mask[mem.req_addr[5:3]*8+b])
              value[b*8+:8] = mem.req_data[b*8+:8];
          end
          if ((mem.req_mask >> (mem.req_addr[5:3] * 8)) >> 8 != 0)
            fail("uncached mask outside its word");
          device[word] = value;
        end
        default: ;
      endcase
      l2_pending.push_back(request);
    end
  endtask

  // stores: the image takes them in program order once done
  typedef struct {
    logic [SQ_IDX_W-1:0] id;
    word_t word;
    logic [63:0] data;
    logic [7:0] mask;
    bit uncached;
    bit done;
    bit dropped;
  } store_t;

  store_t stores[$];
  logic [SQ_IDX_W-1:0] next_store_id;
  int stores_done = 0;
  int stores_dropped = 0;
  bit store_taken;
  int burst_left;
  word_t burst_word;

  function automatic bit store_pending(word_t word);
    foreach (stores[i]) if (stores[i].word == word) return 1'b1;
    return 1'b0;
  endfunction

  longint unsigned last_store_done;

  task automatic apply_done_stores();
    while (stores.size() != 0 && stores[0].done) begin
      if (!stores[0].dropped) begin
        if (stores[0].uncached) begin
          int word = int'(({stores[0].word, 3'd0} - DeviceBase) >> 3);
          logic [63:0] value = device_expected.exists(word) ? device_expected[word] : 64'd0;
          for (int b = 0; b < 8; b++) if (stores[0].mask[b]) value[b*8+:8] = stores[0].data[b*8+:8];
          device_expected[word] = value;
        end else begin
          logic [63:0] value = expected_word(stores[0].word);
          for (int b = 0; b < 8; b++) if (stores[0].mask[b]) value[b*8+:8] = stores[0].data[b*8+:8];
          reference[stores[0].word] = value;
        end
      end
      stores.delete(0);
    end
  endtask

  task automatic store_observe();
    if (lsu.store_done) begin
      int found = -1;
      foreach (stores[i])
      if (found < 0 && !stores[i].done && stores[i].id == lsu.store_done_id) found = i;
      if (debug)
        $display("%0d: store done id %0d buserr %0d", cycle, lsu.store_done_id, buserr.valid);
      if (found < 0) begin
        fail($sformatf("store done for id %0d that is not pending", lsu.store_done_id));
      end else begin
        stores[found].done = 1'b1;
        stores_done++;
        last_store_done = cycle;
        if (buserr.valid) begin
          if (buserr.kind != BUSERR_STORE_FILL) fail("store dropped with the wrong bus error kind");
          if (buserr.addr[PADDR_W-1:6] != stores[found].word[PADDR_W-1:6]) begin
            fail("bus error names another line");
          end
          if (!fill_errors.exists(stores[found].word[PADDR_W-1:6])) begin
            fail("store dropped on a line with no error");
          end
          stores[found].dropped = 1'b1;
          stores_dropped++;
        end
      end
      apply_done_stores();
    end else if (buserr.valid) begin
      fail("bus error without a store done");
    end
    if (stores.size() != 0 && cycle - last_store_done == 3000) fail("the drain made no progress");
  endtask

  task automatic store_port();
    if (store_taken) begin
      store_taken = 1'b0;
      lsu.store_valid = 1'b0;
    end
    if (!lsu.store_valid && !quiet && !cleaning && !head.busy && !head_wanted && stores.size() < 12 &&
        chance(
            350
        )) begin
      store_t store;
      bit uncached = chance(40);
      int size = $urandom % 4;
      int offset = ($urandom % (8 >> size)) << size;
      // bursts of sub-word stores to one word, then loads of it
      if (burst_left != 0) begin
        burst_left--;
        store.word = burst_word;
        uncached   = 1'b0;
      end else if (chance(100)) begin
        burst_left = 3;
        burst_word = pick_word(1'b1);
        store.word = burst_word;
        uncached   = 1'b0;
      end else if (uncached) begin
        store.word = word_t'((DeviceBase >> 3) + word_t'($urandom % DeviceWords));
      end else begin
        store.word = pick_word(chance(500));
      end
      if (!uncached && (loads_on_word(store.word) || walk_on_word(store.word, 1'b0))) return;
      store.id = next_store_id;
      store.data = {$urandom, $urandom};
      store.mask = (uncached || chance(500)) ? 8'(((1 << (1 << size)) - 1) << offset) :
          8'($urandom);
      if (store.mask == 0) store.mask = 8'h01;
      store.uncached = uncached;
      store.done = 1'b0;
      store.dropped = 1'b0;
      stores.push_back(store);
      if (debug)
        $display(
            "%0d: store push id %0d addr %h mask %h uncached %0d",
            cycle,
            store.id,
            {
              store.word, 3'd0
            },
            store.mask,
            uncached
        );
      next_store_id++;
      lsu.store_valid = 1'b1;
      lsu.store_paddr = store.word;
      lsu.store_data = store.data;
      lsu.store_mask = store.mask;
      lsu.store_uncached = uncached;
      lsu.store_id = store.id;
    end
    if (lsu.store_valid && lsu.store_ready) store_taken = 1'b1;
  endtask

  // load pipe: index in the first cycle, tag or kill in the second
  typedef struct {
    bit valid;
    word_t word;
    logic [63:0] expected;
    bit killed;
  } load_stage_t;

  typedef struct {
    word_t word;
    logic [DC_MSHR_W-1:0] mshr;
    longint unsigned since;
  } load_wait_t;

  load_stage_t dc1;
  load_stage_t dc2;
  load_stage_t dc3;
  load_wait_t waiting[$];
  word_t retry[$];
  int loads_hit = 0;
  int loads_missed = 0;
  int loads_nacked = 0;
  int loads_faulted = 0;

  function automatic bit loads_on_word(word_t word);
    if (dc1.valid && dc1.word == word) return 1'b1;
    if (dc2.valid && dc2.word == word) return 1'b1;
    if (dc3.valid && dc3.word == word) return 1'b1;
    return 1'b0;
  endfunction

  task automatic load_port();
    // refills wake the loads that wait on them
    if (lsu.refill_valid) begin
      for (int i = waiting.size() - 1; i >= 0; i--) begin
        if (waiting[i].mshr == lsu.refill_mshr) begin
          if (lsu.refill_error) begin
            loads_faulted++;
            if (!fill_errors.exists(waiting[i].word[PADDR_W-1:6])) begin
              fail("refill error on a line with no injected error");
            end
          end else begin
            retry.push_back(waiting[i].word);
          end
          waiting.delete(i);
        end
      end
    end
    foreach (waiting[i]) begin
      if (cycle - waiting[i].since > 3000) begin
        fail($sformatf("load of %h waits for ever on mshr %0d", waiting[i].word, waiting[i].mshr));
        waiting.delete(i);
        break;
      end
    end

    // dc3: data of a hit
    if (dc3.valid) begin
      if (lsu.load_data !== dc3.expected) begin
        fail($sformatf(
             "load of %h returned %h expected %h", {dc3.word, 3'd0}, lsu.load_data, dc3.expected));
      end
    end
    dc3.valid = 1'b0;

    // dc2: one outcome for every load not killed
    if (dc2.valid) begin
      if (int'(lsu.load_hit) + int'(lsu.load_miss) + int'(lsu.load_nack) != 1) begin
        fail("load without exactly one of hit, miss and nack");
      end
      if (lsu.load_hit) begin
        loads_hit++;
        dc3 = dc2;
      end else if (lsu.load_miss) begin
        load_wait_t wait_entry;
        loads_missed++;
        wait_entry.word  = dc2.word;
        wait_entry.mshr  = lsu.load_mshr;
        wait_entry.since = cycle;
        waiting.push_back(wait_entry);
      end else begin
        loads_nacked++;
        retry.push_back(dc2.word);
      end
    end else if (lsu.load_hit || lsu.load_miss || lsu.load_nack) begin
      fail("load outcome with no load in dc2");
    end
    dc2.valid = 1'b0;

    // dc1: tag or kill
    if (dc1.valid) begin
      dc1.killed = chance(30);
      lsu.load_kill = dc1.killed;
      lsu.load_ptag = dc1.word[PADDR_W-1:12];
      if (!dc1.killed) dc2 = dc1;
    end else begin
      lsu.load_kill = 1'b0;
      lsu.load_ptag = '0;
    end
    dc1.valid = 1'b0;

    // new load; words with a store in flight are left to forwarding
    lsu.load_valid = 1'b0;
    if (!quiet && chance(600)) begin
      word_t word;
      if (retry.size() != 0 && chance(700)) begin
        word = retry.pop_front();
      end else if (burst_left == 0 && chance(300)) begin
        word = burst_word;
      end else begin
        word = pick_word(chance(500));
      end
      if (store_pending(
              word
          ) || (head.busy && !head.io && head.word == word) || walk_on_word(
              word, 1'b1
          )) begin
        retry.push_back(word);
      end else begin
        lsu.load_valid = 1'b1;
        lsu.load_index = {word[11:3], 3'd0};
        lsu.load_id = '0;
        // a zero hash stands for a replayed load
        lsu.load_pc_hash = chance(300) ? 8'd0 : 8'($urandom_range(1, 255));
        dc1.valid = 1'b1;
        dc1.word = word;
        dc1.expected = expected_word(word);
      end
    end
  endtask

  // head port: atomics and i/o loads once the stores have drained
  typedef struct {
    bit busy;
    bit taken;
    bit io;
    amo_op_e op;
    bit word_op;
    word_t word;
    paddr_t addr;
    logic [63:0] operand;
    logic [63:0] expected_result;
    logic [63:0] expected_memory;
    bit sc_may_fail;
    bit sc_expect_fail;
  } head_t;

  head_t head;
  bit head_wanted;
  longint unsigned head_start;
  bit reservation;
  line_t reservation_line;
  longint unsigned reservation_time;
  int atomics = 0;

  function automatic logic [63:0] sext32(logic [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  task automatic head_port();
    if (head.taken) begin
      head.taken = 1'b0;
      lsu.head_valid = 1'b0;
    end
    lsu.clear_reservation = 1'b0;
    if (lsu.head_resp_valid) begin
      if (!head.busy) begin
        fail("head response with nothing sent");
      end else if (head.io) begin
        int word = int'((head.addr - DeviceBase) >> 3);
        logic [63:0] value = device_expected.exists(word) ? device_expected[word] : 64'd0;
        if (lsu.head_resp_error || lsu.head_resp_data !== value) begin
          fail($sformatf(
               "i/o load of word %0d returned %h expected %h", word, lsu.head_resp_data, value));
        end
      end else if (lsu.head_resp_error) begin
        if (!fill_errors.exists(head.word[PADDR_W-1:6])) fail("atomic faulted on a good line");
      end else begin
        atomics++;
        if (head.op == AMO_SC) begin
          if (lsu.head_resp_sc_fail == (lsu.head_resp_data == 64'd0)) begin
            fail("sc result and fail flag disagree");
          end
          if (lsu.head_resp_sc_fail && !head.sc_may_fail) fail("sc failed with a held reservation");
          if (!lsu.head_resp_sc_fail && head.sc_expect_fail)
            fail("sc succeeded without a reservation");
          if (!lsu.head_resp_sc_fail) reference[head.word] = head.expected_memory;
          reservation = 1'b0;
        end else begin
          if (lsu.head_resp_data !== head.expected_result) begin
            fail($sformatf(
                 "%s of %h returned %h expected %h",
                 head.op.name(),
                 head.addr,
                 lsu.head_resp_data,
                 head.expected_result
                 ));
          end
          reference[head.word] = head.expected_memory;
          if (head.op == AMO_LR) begin
            reservation = 1'b1;
            reservation_line = head.word[PADDR_W-1:6];
            reservation_time = cycle;
          end
        end
      end
      if (cycle - head_start > 200)
        $display(
            "%0d: head op %s io %0d took %0d cycles",
            cycle,
            head.op.name(),
            head.io,
            cycle - head_start
        );
      head.busy = 1'b0;
    end
    if (!head.busy && !head_wanted && !quiet && chance(20)) head_wanted = 1'b1;
    if (head_wanted && !head.busy && !cleaning && stores.size() == 0 && !lsu.store_valid &&
        !walks_busy()) begin
      logic [63:0] old_word;
      logic [63:0] old_value;
      logic [63:0] operand = {$urandom, $urandom};
      logic [63:0] new_value;
      head_wanted = 1'b0;
      head_start = cycle;
      head.busy = 1'b1;
      head.io = chance(150);
      if (head.io) begin
        head.addr = DeviceBase + paddr_t'(($urandom % DeviceWords) * 8);
      end else begin
        head.word = (reservation && chance(500)) ? {reservation_line, 3'($urandom % 8)} :
            pick_word(chance(500));
        head.word_op = chance(500);
        head.addr = {head.word, head.word_op ? 3'($urandom % 2) << 2 : 3'd0};
        head.op = amo_op_e'($urandom % 11);
        if (chance(300)) head.op = reservation ? AMO_SC : AMO_LR;
        old_word = expected_word(head.word);
        old_value = !head.word_op ? old_word :
            head.addr[2] ? sext32(old_word[63:32]) : sext32(old_word[31:0]);
        operand = head.word_op ? sext32(operand[31:0]) : operand;
        case (head.op)
          AMO_LR: new_value = old_value;
          AMO_SC, AMO_SWAP: new_value = operand;
          AMO_ADD: new_value = old_value + operand;
          AMO_XOR: new_value = old_value ^ operand;
          AMO_AND: new_value = old_value & operand;
          AMO_OR: new_value = old_value | operand;
          AMO_MIN: new_value = ($signed(old_value) < $signed(operand)) ? old_value : operand;
          AMO_MAX: new_value = ($signed(old_value) < $signed(operand)) ? operand : old_value;
          AMO_MINU:
          new_value = (head.word_op ? old_value[31:0] < operand[31:0] : old_value < operand) ?
              old_value : operand;
          default:
          new_value = (head.word_op ? old_value[31:0] < operand[31:0] : old_value < operand) ?
              operand : old_value;
        endcase
        head.operand = operand;
        head.expected_result = old_value;
        head.expected_memory = !head.word_op ? new_value : head.addr[2] ?
            {new_value[31:0], old_word[31:0]} : {old_word[63:32], new_value[31:0]};
        head.sc_expect_fail = (head.op == AMO_SC) &&
            !(reservation && reservation_line == head.word[PADDR_W-1:6]);
        head.sc_may_fail = head.sc_expect_fail || (cycle - reservation_time > 100);
        if (head.op == AMO_SC && head.sc_expect_fail) reservation = 1'b0;
      end
      lsu.head_valid = 1'b1;
      lsu.head_io_load = head.io;
      lsu.head_amo = head.op;
      lsu.head_word = head.word_op;
      lsu.head_paddr = head.addr;
      lsu.head_size = head.io ? SIZE_D : (head.word_op ? SIZE_W : SIZE_D);
      lsu.head_data = head.operand;
    end
    if (lsu.head_valid && lsu.head_ready) head.taken = 1'b1;
    if (reservation && chance(2)) begin
      lsu.clear_reservation = 1'b1;
      reservation = 1'b0;
      // a clear that meets an sc already sent may reach the cache first, so the sc may fail
      if (head.busy && !head.io && head.op == AMO_SC) head.sc_may_fail = 1'b1;
    end
  endtask

  // walkers: pte reads and a/d updates, one read at a time from each of the two
  typedef struct {
    bit busy;
    bit update;
    word_t word;
    logic [63:0] expected;
    logic [7:0] set_bits;
  } walk_t;

  walk_t walk[2];
  bit walk_taken;
  int walks = 0;
  // answers given while the other walker's read was out
  int walks_overlapped = 0;

  function automatic bit walk_on_word(word_t word, bit updates_only);
    foreach (walk[w]) begin
      if (walk[w].busy && walk[w].word == word && (walk[w].update || !updates_only)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit walks_busy();
    return walk[0].busy || walk[1].busy;
  endfunction

  task automatic ptw_port();
    if (walk_taken) begin
      walk_taken = 1'b0;
      ptw.req_valid = 1'b0;
    end
    if (ptw.resp_valid) begin
      int w = int'(ptw.resp_id);
      logic [63:0] value = expected_word(walk[w].word);
      if (!walk[w].busy) begin
        fail($sformatf("walker %0d response with nothing sent", w));
      end else if (ptw.resp_error) begin
        if (!fill_errors.exists(walk[w].word[PADDR_W-1:6])) fail("walk faulted on a good line");
      end else begin
        walks++;
        if (walk[1-w].busy && !(ptw.req_valid && ptw.req_id == 1'(1 - w))) walks_overlapped++;
        if (ptw.resp_data !== value) begin
          fail($sformatf(
               "pte read of %h returned %h expected %h", {walk[w].word, 3'd0}, ptw.resp_data, value
               ));
        end
        if (walk[w].update && value == walk[w].expected) begin
          reference[walk[w].word] = {
            walk[w].expected[63:8], walk[w].expected[7:0] | walk[w].set_bits
          };
        end
      end
      walk[w].busy = 1'b0;
    end
    if (!ptw.req_valid && !quiet && !cleaning && chance(40)) begin
      int w = chance(500) ? 1 : 0;
      word_t word = pick_word(chance(500));
      if (!walk[w].busy && !store_pending(
              word
          ) && !(head.busy && head.word == word) && !loads_on_word(
              word
          ) && !walk_on_word(
              word, 1'b0
          )) begin
        walk[w].busy = 1'b1;
        walk[w].word = word;
        walk[w].update = chance(500);
        walk[w].expected = chance(800) ? expected_word(word) : {$urandom, $urandom};
        walk[w].set_bits = 8'($urandom) | 8'h40;
        ptw.req_valid = 1'b1;
        ptw.req_id = 1'(w);
        ptw.req_paddr = word;
        ptw.req_update = walk[w].update;
        ptw.req_expected = walk[w].expected;
        ptw.req_set_bits = walk[w].set_bits;
      end
    end
    if (ptw.req_valid && ptw.req_ready) walk_taken = 1'b1;
  endtask

  // fence.i clean: every dirty line must reach the l2
  bit cleaning;
  bit clean_release;
  int clean_hold;
  int cleans = 0;

  task automatic fence_port();
    if (!cleaning && fence.dcache_clean_done) fail("clean done without a clean request");

    // the request may stay up for some cycles after done; it starts no second walk
    if (clean_release) begin
      if (clean_hold > 0) begin
        clean_hold--;
        return;
      end
      clean_release = 1'b0;
      fence.dcache_clean_request = 1'b0;
      return;
    end
    if (cleaning && fence.dcache_clean_done) begin
      cleaning = 1'b0;
      clean_release = 1'b1;
      clean_hold = $urandom_range(0, 3);
      cleans++;
      foreach (reference[word]) begin
        if (word >= word_t'(MainBase >> 3)) begin
          logic [63:0] value = memory_line(word[PADDR_W-1:6]) [word[5:3]*64+:64];
          if (value !== reference[word]) begin
            fail($sformatf(
                 "after the clean, memory at %h holds %h expected %h",
                 {
                   word, 3'd0
                 },
                 value,
                 reference[word]
                 ));
          end
        end
      end
      return;
    end
    if (!cleaning && quiet && stores.size() == 0 && !head.busy && !walks_busy() &&
        waiting.size() == 0 && chance(
            20
        )) begin
      cleaning = 1'b1;
      fence.dcache_clean_request = 1'b1;
    end
  endtask

  task automatic reset_traffic();
    lsu.load_valid = 1'b0;
    lsu.store_valid = 1'b0;
    lsu.head_valid = 1'b0;
    lsu.clear_reservation = 1'b0;
    ptw.req_valid = 1'b0;
    fence.dcache_clean_request = 1'b0;
    mem.resp_valid = 1'b0;
    mem.req_ready = 1'b0;
    dc1.valid = 1'b0;
    dc2.valid = 1'b0;
    dc3.valid = 1'b0;
    waiting.delete();
    retry.delete();
    stores.delete();
    store_taken = 1'b0;
    burst_left = 0;
    head.busy = 1'b0;
    head.taken = 1'b0;
    head_wanted = 1'b0;
    walk[0].busy = 1'b0;
    walk[1].busy = 1'b0;
    walk_taken = 1'b0;
    cleaning = 1'b0;
    clean_release = 1'b0;
    clean_hold = 0;
    reservation = 1'b0;
    l2_pending.delete();
    foreach (mshr_open[i]) mshr_open[i] = 1'b0;
    line_fill_open.delete();
    writeback_open.delete();
    // dirty lines die with the reset, so memory is the image again
    reference.delete();
    foreach (memory[line])
      for (int w = 0; w < 8; w++) reference[{line, 3'(w)}] = memory[line][w*64+:64];
    device_expected.delete();
    foreach (device[word]) device_expected[word] = device[word];
  endtask


  // directed cases, run before the random traffic; each drives the ports itself just
  // after the falling edge, once the models have run
  int directed_cases = 0;

  task automatic step();
    @(negedge clk);
    #1;
  endtask

  function automatic word_t main_word(int tag, int set, int word);
    return word_t'((MainBase + paddr_t'(tag * 4096 + set * 64 + word * 8)) >> 3);
  endfunction

  task automatic d_store(word_t word, logic [63:0] data, logic [7:0] mask, bit uncached);
    store_t store;
    store.id = next_store_id;
    store.word = word;
    store.data = data;
    store.mask = mask;
    store.uncached = uncached;
    store.done = 1'b0;
    store.dropped = 1'b0;
    stores.push_back(store);
    next_store_id++;
    lsu.store_valid = 1'b1;
    lsu.store_paddr = word;
    lsu.store_data = data;
    lsu.store_mask = mask;
    lsu.store_uncached = uncached;
    lsu.store_id = store.id;
    while (!lsu.store_ready) step();
    step();
    lsu.store_valid = 1'b0;
  endtask

  task automatic d_wait_stores();
    int limit = 0;
    while (stores.size() != 0 && limit < 2000) begin
      step();
      limit++;
    end
    if (stores.size() != 0) fail("directed stores never done");
  endtask

  // a load with retries; outcome 0 hit at once, 1 missed first, 2 faulted
  task automatic d_load(word_t word, output int outcome, output logic [DC_MSHR_W-1:0] first_mshr);
    bit done = 1'b0;
    int tries = 0;
    outcome = 0;
    first_mshr = '0;
    while (!done && tries < 50) begin
      logic [63:0] expected = expected_word(word);
      tries++;
      lsu.load_valid = 1'b1;
      lsu.load_index = {word[11:3], 3'd0};
      step();
      lsu.load_valid = 1'b0;
      lsu.load_ptag  = word[PADDR_W-1:12];
      lsu.load_kill  = 1'b0;
      step();
      if (lsu.load_hit) begin
        step();
        if (lsu.load_data !== expected) begin
          fail($sformatf(
               "directed load of %h returned %h expected %h", {word, 3'd0}, lsu.load_data, expected
               ));
        end
        done = 1'b1;
      end else if (lsu.load_miss) begin
        logic [DC_MSHR_W-1:0] mshr = lsu.load_mshr;
        bit refilled = 1'b0;
        int limit = 0;
        if (outcome == 0) begin
          outcome = 1;
          first_mshr = mshr;
        end
        while (!refilled && limit < 1000) begin
          step();
          limit++;
          refilled = lsu.refill_valid && (lsu.refill_mshr == mshr);
        end
        if (!refilled) fail("directed load never refilled");
        if (lsu.refill_error) begin
          outcome = 2;
          done = 1'b1;
        end
      end else begin
        step();
      end
    end
    if (!done) fail($sformatf("directed load of %h never finished", {word, 3'd0}));
  endtask

  task automatic d_clean();
    int limit = 0;
    fence.dcache_clean_request = 1'b1;
    while (!fence.dcache_clean_done && limit < 5000) begin
      step();
      limit++;
    end
    if (!fence.dcache_clean_done) fail("directed clean never done");
    step();
    fence.dcache_clean_request = 1'b0;
    foreach (reference[word]) begin
      if (word >= word_t'(MainBase >> 3)) begin
        if (memory_line(word[PADDR_W-1:6]) [word[5:3]*64+:64] !== reference[word]) begin
          fail($sformatf("after the directed clean, memory at %h is stale", {word, 3'd0}));
        end
      end
    end
    step();
  endtask

  task automatic d_io_load(int device_word, output logic [63:0] value);
    int limit = 0;
    lsu.head_valid = 1'b1;
    lsu.head_io_load = 1'b1;
    lsu.head_amo = AMO_LR;
    lsu.head_word = 1'b0;
    lsu.head_paddr = DeviceBase + paddr_t'(device_word * 8);
    lsu.head_size = SIZE_D;
    lsu.head_data = '0;
    while (!lsu.head_ready) step();
    step();
    lsu.head_valid = 1'b0;
    while (!lsu.head_resp_valid && limit < 1000) begin
      step();
      limit++;
    end
    value = lsu.head_resp_data;
    if (!lsu.head_resp_valid || lsu.head_resp_error) fail("directed i/o load failed");
    step();
  endtask

  task automatic run_directed();
    int outcome;
    int second;
    logic [DC_MSHR_W-1:0] mshr;
    logic [DC_MSHR_W-1:0] other;
    logic [63:0] value;
    word_t word;
    fill_error_permille = 0;
    lsu.load_valid = 1'b0;
    while (!lsu.store_ready) step();

    // a miss, then a hit on the same line
    d_load(main_word(1, 5, 0), outcome, mshr);
    if (outcome != 1) fail("first load of a line did not miss");
    d_load(main_word(1, 5, 3), outcome, mshr);
    if (outcome != 0) fail("load of a present line did not hit");
    directed_cases++;

    // two loads to one missing line share a miss register
    word = main_word(2, 6, 1);
    lsu.load_valid = 1'b1;
    lsu.load_index = {word[11:3], 3'd0};
    step();
    lsu.load_ptag  = word[PADDR_W-1:12];
    lsu.load_kill  = 1'b0;
    lsu.load_index = {word[11:3] + 9'd1, 3'd0};
    step();
    lsu.load_valid = 1'b0;
    if (!lsu.load_miss) fail("first of two loads did not miss");
    mshr = lsu.load_mshr;
    step();
    if (!lsu.load_miss && !lsu.load_nack) fail("second of two loads neither missed nor retried");
    if (lsu.load_miss && lsu.load_mshr != mshr) fail("secondary miss took a second miss register");
    other = lsu.load_mshr;
    for (int i = 0; i < 200 && !(lsu.refill_valid && lsu.refill_mshr == mshr); i++) step();
    d_load(word, outcome, other);
    d_load(word + 1, outcome, other);
    if (outcome != 0) fail("secondary miss line not present after its refill");
    directed_cases++;

    // sub-word stores to one word back to back, on a missing then a present line
    for (int round = 0; round < 2; round++) begin
      word = main_word(3, 7, 2);
      d_store(word, 64'h1111_1111_1111_1111 << round, 8'h01, 1'b0);
      d_store(word, 64'h2222_2222_2222_2222 << round, 8'h02, 1'b0);
      d_store(word, 64'h3333_3333_3333_3333 << round, 8'h0c, 1'b0);
      d_store(word, 64'h4444_4444_4444_4444 << round, 8'hf0, 1'b0);
      d_store(word, 64'h5555_5555_5555_5555 << round, 8'h81, 1'b0);
      d_wait_stores();
      d_load(word, outcome, other);
    end
    directed_cases++;

    // stores interleaved with loads of another line every cycle
    d_load(main_word(4, 8, 0), outcome, other);
    for (int i = 0; i < 8; i++) begin
      lsu.load_valid  = 1'b1;
      lsu.load_index  = {main_word(4, 8, i % 8) [11:3], 3'd0};
      lsu.store_valid = 1'b1;
      begin
        store_t store;
        store.id = next_store_id;
        store.word = main_word(1, 5, i);
        store.data = {$urandom, $urandom};
        store.mask = 8'($urandom) | 8'h01;
        store.uncached = 1'b0;
        store.done = 1'b0;
        store.dropped = 1'b0;
        stores.push_back(store);
        next_store_id++;
        lsu.store_paddr = store.word;
        lsu.store_data = store.data;
        lsu.store_mask = store.mask;
        lsu.store_uncached = 1'b0;
        lsu.store_id = store.id;
      end
      while (!lsu.store_ready) step();
      step();
      lsu.store_valid = 1'b0;
      lsu.load_valid  = 1'b0;
      lsu.load_ptag   = main_word(4, 8, 0) [PADDR_W-1:12];
      lsu.load_kill   = 1'b1;
      step();
      lsu.load_kill = 1'b0;
    end
    d_wait_stores();
    for (int i = 0; i < 8; i++) d_load(main_word(1, 5, i), outcome, other);
    directed_cases++;

    // a dirty line written back and refilled while the write-back is still unanswered
    word = main_word(5, 9, 4);
    d_store(word, 64'hfeed_f00d_dead_beef, 8'hff, 1'b0);
    d_wait_stores();
    writeback_delay = 80;
    for (int tag = 6; tag < 40 && !writeback_open.exists(word[PADDR_W-1:6]); tag++) begin
      d_load(main_word(tag, 9, 0), outcome, other);
    end
    if (!writeback_open.exists(word[PADDR_W-1:6])) fail("the dirty line was never written back");
    d_load(word, outcome, other);
    writeback_delay = 0;
    directed_cases++;

    // a committed store whose fill fails is dropped, reported, and a clean still completes
    word = main_word(2, 10, 0);
    force_error = 1'b1;
    force_error_line = word[PADDR_W-1:6];
    second = stores_dropped;
    d_store(word, 64'h0bad_0bad_0bad_0bad, 8'hff, 1'b0);
    d_wait_stores();
    if (stores_dropped != second + 1) fail("store with a failed fill was not dropped");
    d_clean();
    d_load(word, outcome, other);
    directed_cases++;

    // an uncached store then an i/o load of the same register
    d_store(word_t'((DeviceBase >> 3) + 2), 64'h0123_4567_89ab_cdef, 8'hff, 1'b1);
    d_wait_stores();
    d_io_load(2, value);
    if (value !== 64'h0123_4567_89ab_cdef) fail("i/o load did not see the older uncached store");
    directed_cases++;

    d_clean();
    fill_error_permille = 300;
    $display("tb_dcache: %0d directed cases done", directed_cases);
    directed = 1'b0;
  endtask

  initial begin
    @(posedge rst_n);
    step();
    run_directed();
  end

  initial begin
    debug = $test$plusargs("debug");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    reset_traffic();
    reset_left = 3;
    burst_word = word_t'(MainBase >> 3);
    next_store_id = '0;
    last_line_response = 0;
  end

  always @(negedge clk) begin
    cycle++;
    if (reset_left != 0) begin
      reset_left--;
      if (reset_left == 0) rst_n = 1'b1;
    end else begin
      l2_model();
      store_observe();
      if (!directed) begin
        load_port();
        store_port();
        head_port();
        ptw_port();
        fence_port();
      end
      // quiet spells let the fence clean run and everything drain
      quiet = ((cycle / 2000) % 4 == 3) || (cycle >= Cycles);
      if (cycle == Cycles / 2 + 333 && !directed) begin
        $display("tb_dcache: reset in mid-traffic at cycle %0d", cycle);
        rst_n = 1'b0;
        reset_traffic();
        reset_left = 2;
      end
    end
    if (cycle == Cycles + 4000) begin
      if (stores.size() != 0) fail($sformatf("%0d stores never done", stores.size()));
      if (waiting.size() != 0) fail($sformatf("%0d loads never refilled", waiting.size()));
      if (head.busy) fail("head request never answered");
      if (walks_busy()) fail("walker request never answered");
      if (walks_overlapped == 0) fail("no walker read was answered while the other's was out");
      foreach (device_expected[word]) begin
        if (device[word] !== device_expected[word]) fail($sformatf("device word %0d wrong", word));
      end
      if (cleans == 0) fail("no fence clean ran");
      if ($bits(dut.tag_ram.wdata) != TagRowBits) begin
        fail($sformatf("tag row is %0d bits, specified %0d", $bits(dut.tag_ram.wdata), TagRowBits));
      end
      if (loads_hit < 1000 || loads_missed < 100 || stores_done < 1000 || atomics < 20) begin
        fail("too little traffic");
      end
      $display(
          "tb_dcache: loads %0d hit %0d missed %0d nacked %0d faulted, stores %0d done %0d dropped, %0d atomics, %0d walks (%0d beside the other walker's), %0d cleans",
          loads_hit, loads_missed, loads_nacked, loads_faulted, stores_done, stores_dropped,
          atomics, walks, walks_overlapped, cleans);
      if (dut.dcache_checker.failures != 0) begin
        fail($sformatf("%0d checker assertions failed", dut.dcache_checker.failures));
      end
      if (errors == 0) $display("PASS tb_dcache");
      else $display("FAIL tb_dcache with %0d errors", errors);
      $finish;
    end
  end

endmodule
