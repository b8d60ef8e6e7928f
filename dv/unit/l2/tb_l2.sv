/* verilator coverage_off */
// testbench state is updated in order on the falling edge, as testbench code does
/* verilator lint_off BLKSEQ */
module tb_l2 #(
    parameter int SETS = 8,
    // random traffic touches this many sets, spread evenly over the array
    parameter int TRAFFIC_SETS = 8
);
  import dgf_pkg::*;

  localparam int SetStride = SETS / TRAFFIC_SETS;
  localparam int Cycles = 20000;
  localparam logic [PADDR_W-1:0] MainBase = 40'h00_8000_0000;
  localparam logic [PADDR_W-1:0] DeviceBase = 40'h00_1000_1000;
  localparam int IcacheTags = 8;
  localparam int DcacheTags = 8;
  localparam int DeviceWords = 4;

  typedef logic [PADDR_W-1:LINE_OFFSET_W] line_t;
  typedef logic [LINE_BYTES*8-1:0] line_data_t;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  dgf_mem_if icache ();
  dgf_mem_if dcache ();
  dgf_axi_if axi ();
  dgf_buserr_if buserr ();
  dgf_event_if events ();

  dgf_l2 #(
      .SETS(SETS)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .icache(icache.l2),
      .dcache(dcache.l2),
      .axi   (axi.master),
      .buserr(buserr.source),
      .events(events.l2)
  );

  int errors = 0;
  longint unsigned cycle = 0;
  int unsigned seed;
  bit in_reset;
  bit directed = 1'b1;
  bit debug;
  int unsigned walk_cycles;

  // bandwidth runs: back-to-back misses from both ports at a fixed memory latency, first reads
  // alone, then reads mixed with write-backs
  bit bandwidth_mode;
  int unsigned memory_latency = 40;
  real read_bound = 0.0;
  real mixed_bound = 0.0;
  bit mixed_phase;
  longint unsigned next_fresh_line = 0;
  longint unsigned axi_read_bytes = 0;
  longint unsigned axi_write_bytes = 0;
  longint unsigned phase_read_bytes[2];
  longint unsigned phase_write_bytes[2];
  int unsigned reads_peak[2];
  int both_answered = 0;

  // fill-buffer cases seen in the design, counted so a run that never reaches one fails; the
  // data of each is checked against the expected memory like any other answer
  int replaced_fills = 0;
  int failed_forwarded_fills = 0;
  int busy_answers = 0;
  int queued_answers = 0;

  always @(posedge clk) begin
    if (rst_n && dut.buffer_cancel) replaced_fills++;
    if (rst_n && dut.fill_buffer.line_failed && dut.fill_buffer.assembling &&
        (dut.fill_buffer.beat_mshr == dut.fill_buffer.assembly_mshr)) begin
      failed_forwarded_fills++;
    end
    if (rst_n && (dut.buffer_start || dut.buffer_bypass) && !dut.mshr_free_any) busy_answers++;
    if (rst_n && dut.buffer_start) queued_answers++;
  end

  // answers of the case with every miss register busy, counted as they come
  bit busy_case;
  int busy_answered;
  line_t busy_icache_lines[2];
  line_t busy_dcache_lines[10];

  always @(posedge clk) begin
    if (busy_case && icache.resp_valid) begin
      busy_answered++;
      if (icache.resp_error || icache.resp_data !== expected_line(
              busy_icache_lines[icache.resp_id[0]]
          ))
        fail("busy miss registers, icache");
    end
    if (busy_case && dcache.resp_valid && dcache.resp_kind == MEM_READ_LINE) begin
      busy_answered++;
      if (dcache.resp_error || dcache.resp_data !== expected_line(
              busy_dcache_lines[dcache.resp_id]
          ))
        fail("busy miss registers, dcache");
    end
  end

  task automatic fail(string text);
    errors++;
    $error("tb_l2: cycle %0d: %s", cycle, text);
  endtask

  // memory behind the slave and the expected memory image
  line_data_t memory[line_t];
  line_data_t expected[line_t];
  bit unknown[line_t];
  logic [63:0] device[int];
  logic [63:0] device_expected[int];
  bit device_unknown[int];

  function automatic line_data_t initial_line(line_t line);
    line_data_t data;
    for (int w = 0; w < 8; w++) data[w*64+:64] = {line[39:8], 8'(w), 24'h5a5a00 ^ 24'(line)};
    return data;
  endfunction

  function automatic line_data_t memory_line(line_t line);
    return memory.exists(line) ? memory[line] : initial_line(line);
  endfunction

  function automatic line_data_t expected_line(line_t line);
    return expected.exists(line) ? expected[line] : initial_line(line);
  endfunction

  function automatic line_t icache_line(int unsigned pick);
    return line_t'(MainBase >> 6) + line_t'((pick % IcacheTags) * SETS * 4 +
                                            ((pick / IcacheTags) % TRAFFIC_SETS) * SetStride);
  endfunction

  function automatic line_t dcache_line(int unsigned pick);
    return line_t'(MainBase >> 6) + line_t'(((pick % DcacheTags) * 4 + 1) * SETS +
                                            ((pick / DcacheTags) % TRAFFIC_SETS) * SetStride);
  endfunction

  // axi slave: random latency, interleaved beats, back-pressure and errors
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    paddr_t addr;
    int beats;
    int sent;
    int error_beat;
    longint unsigned due;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    paddr_t addr;
    int beats;
    logic [2:0] size;
  } write_address_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    paddr_t addr;
    logic [1:0] resp;
    line_data_t data;
    logic [LINE_BYTES-1:0] strobes;
    longint unsigned due;
  } write_t;

  read_t reads[$];
  write_address_t write_addresses[$];
  write_t writes[$];
  line_data_t collect_data;
  logic [LINE_BYTES-1:0] collect_strobes;
  int collect_beats;
  line_data_t burst_data[$];
  logic [LINE_BYTES-1:0] burst_strobes[$];
  int burst_beats[$];
  int read_now;
  bit read_transfer;
  bit write_response_transfer;
  int fill_errors[line_t];
  int writeback_errors[line_t];
  int uncached_write_errors;
  int read_error_permille = 20;
  bit force_error;
  line_t force_error_line;
  int write_response_delay;
  longint unsigned held_until = 0;
  bit held_late[line_t];
  bit icache_background;
  bit icache_stop;
  int write_error_permille = 20;
  int backpressure_permille = 200;
  bit uncached_write_open;
  int outstanding_uncached_writes;
  bit line_read_open[line_t];
  bit line_write_open[line_t];

  function automatic bit chance(int permille);
    return ($urandom % 1000) < permille;
  endfunction

  task automatic axi_slave();
    // transfers that completed at the last rising edge
    if (read_transfer) begin
      read_transfer = 1'b0;
      reads[read_now].sent++;
      if (reads[read_now].sent == reads[read_now].beats) begin
        if (reads[read_now].id != AXI_UNCACHED_ID) begin
          line_read_open.delete(reads[read_now].addr[PADDR_W-1:6]);
        end
        reads.delete(read_now);
      end
    end
    if (write_response_transfer) begin
      write_response_transfer = 1'b0;
      writes.delete(0);
    end

    // read data
    axi.rvalid = 1'b0;
    axi.rlast  = 1'b0;
    axi.rresp  = AXI_RESP_OKAY;
    begin
      int ready_count = 0;
      int pick;
      foreach (reads[i]) if (reads[i].due <= cycle) ready_count++;
      if (ready_count != 0 && !chance(backpressure_permille)) begin
        pick = $urandom % ready_count;
        foreach (reads[i]) begin
          if (reads[i].due <= cycle) begin
            if (pick == 0) read_now = i;
            pick--;
          end
        end
        axi.rvalid = 1'b1;
        axi.rid = reads[read_now].id;
        axi.rlast = (reads[read_now].sent == reads[read_now].beats - 1);
        if (reads[read_now].id == AXI_UNCACHED_ID) begin
          int word = int'((reads[read_now].addr - DeviceBase) >> 3);
          logic [63:0] value = device.exists(word) ? device[word] : 64'd0;
          axi.rdata = reads[read_now].addr[3] ? {value, 64'hdead_beef_dead_beef} :
              {64'hdead_beef_dead_beef, value};
        end else begin
          axi.rdata =
              memory_line(reads[read_now].addr[PADDR_W-1:6]) [reads[read_now].sent*128+:128];
        end
        if (reads[read_now].sent == reads[read_now].error_beat) axi.rresp = AXI_RESP_SLVERR;
      end
    end
    read_transfer = axi.rvalid && axi.rready;
    if (read_transfer) axi_read_bytes += AXI_DATA_W / 8;

    // write responses, in order
    axi.bvalid = 1'b0;
    if (writes.size() != 0 && writes[0].due <= cycle && !chance(backpressure_permille)) begin
      axi.bvalid = 1'b1;
      axi.bid = writes[0].id;
      axi.bresp = writes[0].resp;
    end
    write_response_transfer = axi.bvalid && axi.bready;
    if (write_response_transfer) begin
      if (writes[0].id == AXI_UNCACHED_ID) begin
        int word = int'((writes[0].addr - DeviceBase) >> 3);
        logic [63:0] value = device.exists(word) ? device[word] : 64'd0;
        outstanding_uncached_writes--;
        if (debug)
          $display(
              "%0d: b uncached %h resp %0d strobes %h data %h",
              cycle,
              writes[0].addr,
              writes[0].resp,
              writes[0].strobes,
              writes[0].data[writes[0].addr[5:4]*128+:128]
          );
        if (writes[0].resp == AXI_RESP_OKAY) begin
          for (int b = 0; b < 8; b++) begin
            if (writes[0].strobes[writes[0].addr[5:4]*16+writes[0].addr[3]*8+b]) begin
              value[b*8+:8] = writes[0].data[writes[0].addr[5:4]*128+writes[0].addr[3]*64+b*8+:8];
            end
          end
          device[word] = value;
        end
      end else begin
        line_write_open.delete(writes[0].addr[PADDR_W-1:6]);
        if (writes[0].resp == AXI_RESP_OKAY) memory[writes[0].addr[PADDR_W-1:6]] = writes[0].data;
      end
    end

    // read addresses
    axi.arready = !chance(backpressure_permille);
    if (axi.arvalid && axi.arready) begin
      read_t read;
      read.id = axi.arid;
      read.addr = axi.araddr;
      read.beats = int'(axi.arlen) + 1;
      read.sent = 0;
      read.error_beat = -1;
      read.due = bandwidth_mode ? cycle + memory_latency :
          (held_until > cycle + 4) ? held_until : cycle + 4 + ($urandom % 30);
      if (held_late.exists(axi.araddr[PADDR_W-1:6])) read.due = held_until + 100;
      if (axi.arid == AXI_UNCACHED_ID) begin
        if (axi.arlen != 0) fail("uncached read with more than one beat");
        if (debug) $display("%0d: ar uncached %h", cycle, axi.araddr);
        if (outstanding_uncached_writes != 0 || uncached_write_open) begin
          fail("uncached read issued before older uncached writes were answered");
        end
      end else begin
        line_t line = axi.araddr[PADDR_W-1:6];
        if (axi.arlen != 3 || axi.arsize != 3'd4 || axi.araddr[5:0] != 0) fail("bad line fill");
        if (line_write_open.exists(line)) fail("line fill while a write-back of the line is open");
        if (line_read_open.exists(line)) fail("second fill of one line");
        foreach (reads[i]) if (reads[i].id == axi.arid) fail("read id reused while open");
        line_read_open[line] = 1'b1;
        if ((force_error && line == force_error_line) || chance(read_error_permille)) begin
          force_error = 1'b0;
          read.error_beat = $urandom % 4;
          fill_errors[line] = fill_errors.exists(line) ? fill_errors[line] + 1 : 1;
        end
      end
      reads.push_back(read);
    end

    // write addresses and data
    axi.awready = !chance(backpressure_permille);
    if (axi.awvalid && axi.awready) begin
      write_address_t address;
      address.id = axi.awid;
      address.addr = axi.awaddr;
      address.beats = int'(axi.awlen) + 1;
      address.size = axi.awsize;
      if (axi.awid == AXI_UNCACHED_ID) begin
        if (axi.awlen != 0) fail("uncached write with more than one beat");
        uncached_write_open = 1'b1;
      end else begin
        line_t line = axi.awaddr[PADDR_W-1:6];
        if (axi.awlen != 3 || axi.awsize != 3'd4) fail("bad line write-back");
        if (line_write_open.exists(line)) fail("second write-back of one line while open");
        if (line_read_open.exists(line)) fail("write-back of a line being filled");
        line_write_open[line] = 1'b1;
      end
      write_addresses.push_back(address);
    end
    axi.wready = !chance(backpressure_permille);
    if (axi.wvalid && axi.wready) begin
      axi_write_bytes += AXI_DATA_W / 8;
      collect_data[collect_beats*128+:128]  = axi.wdata;
      collect_strobes[collect_beats*16+:16] = axi.wstrb;
      collect_beats++;
      if (axi.wlast) begin
        burst_data.push_back(collect_data);
        burst_strobes.push_back(collect_strobes);
        burst_beats.push_back(collect_beats);
        collect_beats = 0;
      end
    end

    // data may lead its address, so the two are paired in order
    while (write_addresses.size() != 0 && burst_data.size() != 0) begin
      write_t write;
      write.id   = write_addresses[0].id;
      write.addr = write_addresses[0].addr;
      if (burst_beats[0] != write_addresses[0].beats) fail("write burst length differs from awlen");
      write.data = burst_data[0];
      write.strobes = burst_strobes[0];
      if (write.id == AXI_UNCACHED_ID) begin
        // a single beat sits on the lanes of its own address
        write.data = '0;
        write.strobes = '0;
        write.data[write.addr[5:4]*128+:128] = burst_data[0][127:0];
        write.strobes[write.addr[5:4]*16+:16] = burst_strobes[0][15:0];
        uncached_write_open = 1'b0;
        outstanding_uncached_writes++;
      end else if (burst_strobes[0] != '1) begin
        fail("line write-back without every strobe");
      end
      write.resp = chance(write_error_permille) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      if (write.resp != AXI_RESP_OKAY) begin
        if (write.id == AXI_UNCACHED_ID) uncached_write_errors++;
        else begin
          line_t line = write.addr[PADDR_W-1:6];
          writeback_errors[line] = writeback_errors.exists(line) ? writeback_errors[line] + 1 : 1;
        end
      end
      write.due = bandwidth_mode ? cycle + memory_latency :
          cycle + 2 + ($urandom % 20) + write_response_delay;
      writes.push_back(write);
      write_addresses.delete(0);
      burst_data.delete(0);
      burst_strobes.delete(0);
      burst_beats.delete(0);
    end
  endtask

  // requesters: one request held on each port until taken
  typedef struct {
    bit busy;
    mem_kind_e kind;
    line_t line;
    line_data_t data;
    int word;
    logic [63:0] value;
  } outstanding_t;

  outstanding_t icache_out[2];
  outstanding_t dcache_out[16];
  bit icache_taken;
  bit dcache_taken;
  int responses = 0;
  int error_responses = 0;
  int buserr_seen = 0;

  function automatic bit dcache_line_busy(line_t line);
    foreach (dcache_out[i]) begin
      if (dcache_out[i].busy && (dcache_out[i].kind inside {MEM_READ_LINE, MEM_WRITE_LINE,
          MEM_PREFETCH}) && dcache_out[i].line == line)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_line(string who, line_t line, line_data_t data, logic error);
    if (error) begin
      error_responses++;
      if (!fill_errors.exists(line) || fill_errors[line] == 0) begin
        fail($sformatf("%s: error response for line %h with no injected fill error", who, line));
      end else begin
        fill_errors[line]--;
      end
    end else if (!unknown.exists(line) && data != expected_line(line)) begin
      fail($sformatf("%s: line %h data %h expected %h", who, line, data, expected_line(line)));
    end
  endtask

  task automatic icache_port();
    if (icache_taken) begin
      icache_taken = 1'b0;
      icache_out[icache.req_id[0]].busy = 1'b1;
      icache_out[icache.req_id[0]].kind = MEM_READ_LINE;
      icache_out[icache.req_id[0]].line = icache.req_addr[PADDR_W-1:6];
      icache.req_valid = 1'b0;
    end
    if (icache.resp_valid) begin
      responses++;
      if (!icache_out[icache.resp_id[0]].busy || icache.resp_kind != MEM_READ_LINE) begin
        fail("icache response with nothing outstanding");
      end else begin
        check_line("icache", icache_out[icache.resp_id[0]].line, icache.resp_data,
                   icache.resp_error);
        icache_out[icache.resp_id[0]].busy = 1'b0;
      end
    end
    if (!icache.req_valid && !in_reset && !icache_stop) begin
      for (int i = 0; i < 2; i++) begin
        if (!icache_out[i].busy && !icache.req_valid && chance(300)) begin
          icache.req_valid = 1'b1;
          icache.req_kind = MEM_READ_LINE;
          icache.req_id = 4'(i);
          icache.req_addr = {icache_line($urandom), 6'd0};
          icache.req_size = SIZE_D;
        end
      end
    end
    if (icache.req_valid && icache.req_ready) icache_taken = 1'b1;
  endtask

  task automatic dcache_port();
    if (dcache_taken) begin
      int id = int'(dcache.req_id);
      dcache_taken = 1'b0;
      dcache_out[id].busy = 1'b1;
      dcache_out[id].kind = dcache.req_kind;
      dcache_out[id].line = dcache.req_addr[PADDR_W-1:6];
      dcache.req_valid = 1'b0;
    end
    if (dcache.resp_valid) begin
      int id = int'(dcache.resp_id);
      responses++;
      if (!dcache_out[id].busy || dcache_out[id].kind != dcache.resp_kind) begin
        fail($sformatf(
             "dcache response id %0d kind %s with nothing outstanding", id, dcache.resp_kind.name()
             ));
      end else begin
        case (dcache.resp_kind)
          MEM_READ_LINE:
          check_line("dcache", dcache_out[id].line, dcache.resp_data, dcache.resp_error);
          MEM_READ_IO: begin
            logic [63:0] value = dcache_out[id].word[0] ? dcache.resp_data[127:64] :
                dcache.resp_data[63:0];
            if (dcache.resp_error) fail("uncached read error with none injected");
            else if (!dcache_out[id].value[0] && value != dcache_out[id].data[63:0]) begin
              fail($sformatf(
                   "uncached read of word %0d got %h expected %h",
                   dcache_out[id].word,
                   value,
                   dcache_out[id].data[63:0]
                   ));
            end
          end
          default: ;
        endcase
        dcache_out[id].busy = 1'b0;
      end
    end
    if (!dcache.req_valid && !in_reset) begin
      int unsigned choice = $urandom % 100;
      int id = -1;
      line_t line = dcache_line($urandom);
      if (choice < 40) begin
        for (int i = 0; i < 10; i++) if (!dcache_out[i].busy && id < 0) id = i;
        if (id >= 0 && !dcache_line_busy(line)) begin
          dcache.req_kind = (choice < 4) ? MEM_PREFETCH : MEM_READ_LINE;
          dcache.req_addr = {line, 6'd0};
        end else id = -1;
      end else if (choice < 65) begin
        if (!dcache_out[10].busy && !dcache_line_busy(line)) begin
          id = 10;
          dcache.req_kind = MEM_WRITE_LINE;
          dcache.req_addr = {line, 6'd0};
          for (int w = 0; w < 16; w++) dcache.req_data[w*32+:32] = $urandom;
          dcache.req_mask = '1;
        end
      end else if (choice < 75) begin
        if (!dcache_out[11].busy) begin
          int word = $urandom % DeviceWords;
          int size = $urandom % 4;
          int offset = ($urandom % (8 >> size)) << size;
          logic [63:0] value = {$urandom, $urandom};
          id = 11;
          dcache.req_kind = MEM_WRITE_IO;
          dcache.req_addr = DeviceBase + paddr_t'(word * 8 + offset);
          dcache.req_size = mem_size_e'(size);
          dcache.req_mask = '0;
          dcache.req_data = {8{value}};
          for (int b = 0; b < (1 << size); b++) begin
            dcache.req_mask[(DeviceBase[5:0]+word*8+offset+b)%64] = 1'b1;
          end
        end
      end else if (choice < 85) begin
        if (!dcache_out[12].busy) begin
          int word = $urandom % DeviceWords;
          id = 12;
          dcache.req_kind = MEM_READ_IO;
          dcache.req_addr = DeviceBase + paddr_t'(word * 8);
          dcache.req_size = SIZE_D;
          dcache.req_mask = '0;
        end
      end
      if (id >= 0) begin
        dcache.req_valid = 1'b1;
        dcache.req_id = 4'(id);
        if (dcache.req_kind inside {MEM_READ_LINE, MEM_WRITE_LINE, MEM_PREFETCH}) begin
          dcache.req_size = SIZE_D;
        end
      end
    end
    if (dcache.req_valid && dcache.req_ready) begin
      dcache_taken = 1'b1;
      // the expected image changes when the l2 takes the request
      case (dcache.req_kind)
        MEM_WRITE_LINE: begin
          expected[dcache.req_addr[PADDR_W-1:6]] = dcache.req_data;
          unknown.delete(dcache.req_addr[PADDR_W-1:6]);
        end
        MEM_WRITE_IO: begin
          int word = int'((dcache.req_addr - DeviceBase) >> 3);
          logic [63:0] value = device_expected.exists(word) ? device_expected[word] : 64'd0;
          for (int b = 0; b < 8; b++) begin
            if (dcache.req_mask[dcache.req_addr[5:3]*8+b]) value[b*8+:8] = dcache.req_data[b*8+:8];
          end
          device_expected[word] = value;
          if (debug)
            $display(
                "%0d: take write_io addr %h mask %h data %h -> %h",
                cycle,
                dcache.req_addr,
                dcache.req_mask,
                dcache.req_data[63:0],
                value
            );
        end
        MEM_READ_IO: begin
          int word = int'((dcache.req_addr - DeviceBase) >> 3);
          dcache_out[12].word = word;
          dcache_out[12].data = {
            448'd0, device_expected.exists(word) ? device_expected[word] : 64'd0
          };
          dcache_out[12].value = {63'd0, device_unknown.exists(word)};
          if (debug)
            $display(
                "%0d: take read_io word %0d expect %h", cycle, word, dcache_out[12].data[63:0]
            );
        end
        default: ;
      endcase
    end
  endtask

  // write-back and uncached store errors come back on buserr
  task automatic check_buserr();
    if (buserr.valid) begin
      buserr_seen++;
      if (buserr.kind == BUSERR_WRITEBACK) begin
        line_t line = buserr.addr[PADDR_W-1:6];
        if (!writeback_errors.exists(line) || writeback_errors[line] == 0) begin
          fail($sformatf("write-back error for line %h with none injected", line));
        end else writeback_errors[line]--;
        unknown[line] = 1'b1;
      end else if (buserr.kind == BUSERR_UNCACHED_STORE) begin
        if (uncached_write_errors == 0) fail("uncached store error with none injected");
        else uncached_write_errors--;
        device_unknown[int'((buserr.addr-DeviceBase)>>3)] = 1'b1;
      end else begin
        fail("unexpected bus error kind");
      end
    end
  endtask

  // nothing moves on axi or the ports during reset and the tag walk
  task automatic check_quiet();
    if (axi.arvalid || axi.awvalid || axi.wvalid || axi.rready || axi.bready) begin
      fail("axi valid or ready during reset or the tag walk");
    end
    if (icache.req_ready || dcache.req_ready) fail("request taken during reset or the tag walk");
  endtask

  task automatic start_reset(int length);
    in_reset = 1'b1;
    rst_n = 1'b0;
    axi.rvalid = 1'b0;
    axi.bvalid = 1'b0;
    axi.arready = 1'b0;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    icache.req_valid = 1'b0;
    dcache.req_valid = 1'b0;
    icache_taken = 1'b0;
    dcache_taken = 1'b0;
    foreach (icache_out[i]) icache_out[i].busy = 1'b0;
    foreach (dcache_out[i]) dcache_out[i].busy = 1'b0;
    // every transfer is abandoned and dirty l2 lines are lost
    reads.delete();
    writes.delete();
    write_addresses.delete();
    burst_data.delete();
    burst_strobes.delete();
    burst_beats.delete();
    collect_beats = 0;
    read_transfer = 1'b0;
    write_response_transfer = 1'b0;
    uncached_write_open = 1'b0;
    outstanding_uncached_writes = 0;
    line_read_open.delete();
    line_write_open.delete();
    fill_errors.delete();
    expected.delete();
    unknown.delete();
    device_unknown.delete();
    foreach (memory[line]) expected[line] = memory[line];
    device_expected.delete();
    foreach (device[word]) device_expected[word] = device[word];
    walk_cycles = length + SETS;
  endtask


  // a line that no earlier request touched, so every read misses
  function automatic line_t fresh_line();
    next_fresh_line++;
    return line_t'((MainBase >> 6) + next_fresh_line);
  endfunction

  task automatic bandwidth_ports();
    if (icache_taken) begin
      icache_taken = 1'b0;
      icache_out[icache.req_id[0]].busy = 1'b1;
      icache_out[icache.req_id[0]].line = icache.req_addr[PADDR_W-1:6];
      icache.req_valid = 1'b0;
    end
    if (dcache_taken) begin
      dcache_taken = 1'b0;
      dcache_out[dcache.req_id].busy = 1'b1;
      dcache_out[dcache.req_id].kind = dcache.req_kind;
      dcache_out[dcache.req_id].line = dcache.req_addr[PADDR_W-1:6];
      dcache.req_valid = 1'b0;
    end
    if (icache.resp_valid) begin
      responses++;
      check_line("icache", icache_out[icache.resp_id[0]].line, icache.resp_data, icache.resp_error);
      icache_out[icache.resp_id[0]].busy = 1'b0;
    end
    if (dcache.resp_valid) begin
      responses++;
      if (dcache.resp_kind == MEM_READ_LINE) begin
        check_line("dcache", dcache_out[dcache.resp_id].line, dcache.resp_data, dcache.resp_error);
      end
      dcache_out[dcache.resp_id].busy = 1'b0;
    end

    // the i-cache keeps both misses open and the d-cache its ten, with a write-back of a
    // fresh line in every other request of the mixed phase and far prefetches in between
    if (!icache.req_valid && !in_reset) begin
      for (int i = 0; i < 2; i++) begin
        if (!icache_out[i].busy && !icache.req_valid) begin
          icache.req_valid = 1'b1;
          icache.req_kind = MEM_READ_LINE;
          icache.req_id = 4'(i);
          icache.req_addr = {fresh_line(), 6'd0};
          icache.req_size = SIZE_D;
        end
      end
    end
    if (!dcache.req_valid && !in_reset) begin
      if (mixed_phase && !dcache_out[10].busy && (next_fresh_line % 2 == 0)) begin
        dcache.req_valid = 1'b1;
        dcache.req_kind = MEM_WRITE_LINE;
        dcache.req_id = 4'd10;
        dcache.req_addr = {fresh_line(), 6'd0};
        for (int w = 0; w < 16; w++) dcache.req_data[w*32+:32] = $urandom;
        dcache.req_mask = '1;
        dcache.req_size = SIZE_D;
      end else begin
        for (int i = 0; i < 10; i++) begin
          if (!dcache_out[i].busy && !dcache.req_valid) begin
            dcache.req_valid = 1'b1;
            dcache.req_kind = MEM_READ_LINE;
            dcache.req_id = 4'(i);
            dcache.req_addr = {fresh_line(), 6'd0};
            dcache.req_size = SIZE_D;
          end
        end
        // with every miss register of the d-cache busy, a far prefetch as its prefetcher sends
        if (!dcache.req_valid && !dcache_out[13].busy) begin
          dcache.req_valid = 1'b1;
          dcache.req_kind = MEM_PREFETCH;
          dcache.req_id = 4'd13;
          dcache.req_addr = {fresh_line(), 6'd0};
          dcache.req_size = SIZE_D;
        end
      end
    end
    if (icache.req_valid && icache.req_ready) icache_taken = 1'b1;
    if (dcache.req_valid && dcache.req_ready) begin
      dcache_taken = 1'b1;
      if (dcache.req_kind == MEM_WRITE_LINE) begin
        expected[dcache.req_addr[PADDR_W-1:6]] = dcache.req_data;
        unknown.delete(dcache.req_addr[PADDR_W-1:6]);
      end
    end
  endtask

  // each phase is measured over its last BandwidthWindow cycles
  localparam int BandwidthWindow = 5000;
  localparam int MixedStart = 9000;

  task automatic bandwidth_sample();
    int phase = mixed_phase ? 1 : 0;
    int open_reads = 0;
    foreach (reads[i]) if (reads[i].id != AXI_UNCACHED_ID) open_reads++;
    if (open_reads > int'(reads_peak[phase])) reads_peak[phase] = open_reads;
    if (cycle == MixedStart - BandwidthWindow || cycle == Cycles - BandwidthWindow) begin
      phase_read_bytes[phase]  = axi_read_bytes;
      phase_write_bytes[phase] = axi_write_bytes;
    end
    if (cycle == MixedStart || cycle == Cycles) begin
      real reads_rate = real'(axi_read_bytes - phase_read_bytes[phase]) / BandwidthWindow;
      real writes_rate = real'(axi_write_bytes - phase_write_bytes[phase]) / BandwidthWindow;
      $display(
          "tb_l2: bandwidth %s at %0d cycles of memory latency: axi reads %0.2f, writes %0.2f bytes a cycle, up to %0d line fills open",
          mixed_phase ? "with write-backs" : "reads only", memory_latency, reads_rate, writes_rate,
          reads_peak[phase]);
      if (!mixed_phase && reads_rate < read_bound) begin
        fail($sformatf(
             "axi reads %0.2f bytes a cycle, below the bound %0.2f", reads_rate, read_bound));
      end
      if (mixed_phase && reads_rate + writes_rate < mixed_bound) begin
        fail($sformatf(
             "axi reads and writes %0.2f bytes a cycle, below the bound %0.2f",
             reads_rate + writes_rate,
             mixed_bound
             ));
      end
      mixed_phase = 1'b1;
    end
  endtask

  // directed cases before the random traffic; they drive the ports just after the falling
  // edge, once the models have run
  int directed_cases = 0;

  task automatic step();
    @(negedge clk);
    #1;
  endtask

  task automatic d_request(mem_kind_e kind, paddr_t addr, logic [3:0] id, line_data_t data,
                           logic [LINE_BYTES-1:0] mask, mem_size_e size);
    dcache.req_valid = 1'b1;
    dcache.req_kind = kind;
    dcache.req_addr = addr;
    dcache.req_id = id;
    dcache.req_data = data;
    dcache.req_mask = mask;
    dcache.req_size = size;
    while (!dcache.req_ready) step();
    if (kind == MEM_WRITE_LINE) begin
      expected[addr[PADDR_W-1:6]] = data;
      unknown.delete(addr[PADDR_W-1:6]);
    end
    step();
    dcache.req_valid = 1'b0;
  endtask

  task automatic d_response(logic [3:0] id, output line_data_t data, output logic error);
    int limit = 0;
    while (!(dcache.resp_valid && dcache.resp_id == id) && limit < 3000) begin
      step();
      limit++;
    end
    if (limit >= 3000) fail($sformatf("directed request %0d never answered", id));
    data  = dcache.resp_data;
    error = dcache.resp_error;
    step();
  endtask

  task automatic d_read(line_t line, output logic error);
    line_data_t data;
    d_request(MEM_READ_LINE, {line, 6'd0}, 4'd0, '0, '0, SIZE_D);
    d_response(4'd0, data, error);
    if (!error && data !== expected_line(line)) begin
      fail($sformatf("directed read of %h returned %h expected %h", line, data, expected_line(line)
           ));
    end
  endtask

  task automatic d_write(line_t line, line_data_t data);
    line_data_t ignored;
    logic error;
    d_request(MEM_WRITE_LINE, {line, 6'd0}, 4'd10, data, '1, SIZE_D);
    d_response(4'd10, ignored, error);
  endtask

  task automatic run_directed();
    logic error;
    line_t line;
    line_data_t data;
    logic [63:0] value;
    read_error_permille  = 0;
    write_error_permille = 0;
    while (in_reset) step();

    // a line written back by the d-cache, then read as a hit
    line = dcache_line(3);
    for (int w = 0; w < 16; w++) data[w*32+:32] = $urandom;
    d_write(line, data);
    d_read(line, error);
    directed_cases++;

    // a refill waits for the axi write-back of its own line
    write_response_delay = 150;
    for (int k = 1; k < 12 && !line_write_open.exists(line); k++) begin
      line_data_t filler;
      for (int w = 0; w < 16; w++) filler[w*32+:32] = $urandom;
      d_write(line + line_t'(k * 4 * SETS), filler);
    end
    if (!line_write_open.exists(line)) fail("the dirty l2 line was never written back");
    d_read(line, error);
    write_response_delay = 0;
    directed_cases++;

    // an uncached read waits for the response of the older uncached write
    write_response_delay = 100;
    value = 64'h1234_5678_9abc_def0;
    d_request(MEM_WRITE_IO, DeviceBase + 40'd8, 4'd11, {8{value}}, 64'hff << 8, SIZE_D);
    device_expected[1] = value;
    d_response(4'd11, data, error);
    d_request(MEM_READ_IO, DeviceBase + 40'd8, 4'd12, '0, '0, SIZE_D);
    d_response(4'd12, data, error);
    if (error || data[127:64] !== value) fail("uncached read passed the older uncached write");
    write_response_delay = 0;
    directed_cases++;

    // a failed fill installs nothing and the next read fills again
    line = dcache_line(45);
    force_error = 1'b1;
    force_error_line = line;
    d_read(line, error);
    if (!error) fail("a failed fill was not reported");
    d_read(line, error);
    if (error) fail("the fill after a failed one failed too");
    directed_cases++;

    // both caches miss on one line at once
    line = dcache_line(60);
    icache.req_valid = 1'b1;
    icache.req_kind = MEM_READ_LINE;
    icache.req_id = 4'd1;
    icache.req_addr = {line, 6'd0};
    icache.req_size = SIZE_D;
    dcache.req_valid = 1'b1;
    dcache.req_kind = MEM_READ_LINE;
    dcache.req_id = 4'd2;
    dcache.req_addr = {line, 6'd0};
    dcache.req_size = SIZE_D;
    begin
      bit icache_done = 1'b0;
      bit dcache_done = 1'b0;
      bit icache_taken_now = 1'b0;
      bit dcache_taken_now = 1'b0;
      for (int i = 0; i < 3000 && !(icache_done && dcache_done); i++) begin
        // a request seen ready is taken at the next edge and dropped after it
        if (icache_taken_now) icache.req_valid = 1'b0;
        if (dcache_taken_now) dcache.req_valid = 1'b0;
        icache_taken_now = icache.req_valid && icache.req_ready;
        dcache_taken_now = dcache.req_valid && dcache.req_ready;
        if (icache.resp_valid) begin
          icache_done = 1'b1;
          if (icache.resp_error || icache.resp_data !== expected_line(line))
            fail("shared miss, icache");
        end
        if (dcache.resp_valid) begin
          dcache_done = 1'b1;
          if (dcache.resp_error || dcache.resp_data !== expected_line(line))
            fail("shared miss, dcache");
        end
        step();
      end
      if (!(icache_done && dcache_done)) fail("shared miss not answered to both");
      icache.req_valid = 1'b0;
      dcache.req_valid = 1'b0;
    end
    directed_cases++;

    // a write-back meets its line's fill still in the fill buffer, and a later read returns
    // the written data. i-cache traffic keeps the banks busy, so some beats miss their bank
    // and the line waits in the buffer; the case repeats until the design shows the meeting
    icache_background = 1'b1;
    begin
      int replaced_before = replaced_fills;
      for (int attempt = 0; attempt < 300 && replaced_fills == replaced_before; attempt++) begin
        line = dcache_line(400 + attempt);
        d_read(line, error);
        for (int w = 0; w < 16; w++) data[w*32+:32] = $urandom;
        d_write(line, data);
        d_read(line, error);
      end
      if (replaced_fills == replaced_before) fail("no directed write-back met a buffered fill");
    end
    icache_stop = 1'b1;
    while (icache.req_valid || icache_out[0].busy || icache_out[1].busy) step();
    icache_background = 1'b0;
    icache_stop = 1'b0;
    directed_cases++;

    // every miss register busy: four far prefetches, two i-cache and ten d-cache misses, all
    // held by a slow memory, and each demand line answered with its own data. the lines lie
    // where no other traffic goes, so every request misses
    held_until = cycle + 150;
    busy_answered = 0;
    // the monitor samples a cycle late, so it starts after the last i-cache answer has passed
    step();
    busy_case = 1'b1;
    // the prefetches return last, so every miss register is still busy at the first answer
    for (int k = 0; k < 4; k++) begin
      line = dcache_line(200 + k) + line_t'(2 * SETS);
      held_late[line] = 1'b1;
      d_request(MEM_PREFETCH, {line, 6'd0}, 4'd13, '0, '0, SIZE_D);
    end
    for (int k = 0; k < 2; k++) begin
      busy_icache_lines[k] = dcache_line(230 + k) + line_t'(2 * SETS);
      icache.req_valid = 1'b1;
      icache.req_kind = MEM_READ_LINE;
      icache.req_id = 4'(k);
      icache.req_addr = {busy_icache_lines[k], 6'd0};
      icache.req_size = SIZE_D;
      while (!icache.req_ready) step();
      step();
      icache.req_valid = 1'b0;
    end
    for (int k = 0; k < 10; k++) begin
      busy_dcache_lines[k] = dcache_line(220 + k) + line_t'(2 * SETS);
      dcache.req_valid = 1'b1;
      dcache.req_kind = MEM_READ_LINE;
      dcache.req_id = 4'(k);
      dcache.req_addr = {busy_dcache_lines[k], 6'd0};
      dcache.req_size = SIZE_D;
      while (!dcache.req_ready) step();
      step();
      dcache.req_valid = 1'b0;
    end
    for (int i = 0; i < 3000 && busy_answered < 12; i++) step();
    busy_case = 1'b0;
    if (busy_answered != 12) fail("busy miss registers: not every miss was answered");
    while (line_read_open.size() != 0) step();
    held_until = 0;
    held_late.delete();
    directed_cases++;

    read_error_permille  = 20;
    write_error_permille = 20;
    $display("tb_l2: %0d directed cases done", directed_cases);
    directed = 1'b0;
  endtask

  initial begin
    @(posedge rst_n);
    step();
    if (bandwidth_mode) directed = 1'b0;
    else run_directed();
  end

  initial begin
    debug = $test$plusargs("debug");
    bandwidth_mode = $test$plusargs("bandwidth");
    void'($value$plusargs("mem_latency=%d", memory_latency));
    void'($value$plusargs("read_bound=%f", read_bound));
    void'($value$plusargs("mixed_bound=%f", mixed_bound));
    if (bandwidth_mode) begin
      read_error_permille   = 0;
      write_error_permille  = 0;
      backpressure_permille = 0;
    end
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    icache.req_valid = 1'b0;
    dcache.req_valid = 1'b0;
    axi.rvalid = 1'b0;
    axi.bvalid = 1'b0;
    axi.arready = 1'b0;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    collect_beats = 0;
    start_reset(3);
  end

  always @(negedge clk) begin
    cycle++;
    if (walk_cycles != 0) begin
      walk_cycles--;
      if (walk_cycles == SETS) rst_n = 1'b1;
      if (walk_cycles == 0) in_reset = 1'b0;
      else check_quiet();
      // a request waits from the first cycle after reset
      if (rst_n && !dcache.req_valid) begin
        dcache.req_valid = 1'b1;
        dcache.req_kind = MEM_READ_LINE;
        dcache.req_id = 4'd0;
        dcache.req_addr = {dcache_line(0), 6'd0};
        dcache.req_size = SIZE_D;
      end
      if (dcache.req_valid && dcache.req_ready) fail("request taken during the tag walk");
    end else begin
      axi_slave();
      check_buserr();
      if (icache.resp_valid && dcache.resp_valid) both_answered++;
      if (bandwidth_mode && !directed) begin
        bandwidth_ports();
        bandwidth_sample();
      end else if (!directed) begin
        icache_port();
        dcache_port();
      end else if (icache_background) begin
        icache_port();
      end
      if (cycle == Cycles / 2 && !directed && !bandwidth_mode) begin
        $display("tb_l2: reset in mid-traffic at cycle %0d", cycle);
        start_reset(2);
      end
    end
    if (cycle == Cycles) begin
      // stop new requests and let every open one finish
      in_reset = 1'b1;
      read_error_permille = 0;
      write_error_permille = 0;
    end
    if (cycle == Cycles + 3000) begin
      foreach (icache_out[i]) if (icache_out[i].busy) fail("icache request never answered");
      foreach (dcache_out[i])
      if (dcache_out[i].busy) fail($sformatf("dcache request %0d never answered", i));
      if (responses < 1000) fail($sformatf("only %0d responses", responses));
      $display("tb_l2: %0d responses, %0d error responses, %0d bus errors", responses,
               error_responses, buserr_seen);
      $display("tb_l2: %0d cycles answered both requesters", both_answered);
      $display(
          "tb_l2: fill buffer: %0d write-backs replaced a buffered fill, %0d forwarded fills failed, %0d answers with every miss register busy, %0d answers from the store",
          replaced_fills, failed_forwarded_fills, busy_answers, queued_answers);
      if (!bandwidth_mode) begin
        if (replaced_fills == 0) fail("no write-back met a line still in the fill buffer");
        if (failed_forwarded_fills == 0) fail("no error beat met a forwarded fill");
        if (busy_answers == 0) fail("no fill was answered while every miss register was busy");
        if (queued_answers == 0) fail("no fill was answered from the fill buffer's store");
      end
      if (!bandwidth_mode && both_answered == 0) begin
        fail("no cycle answered both requesters, so an uncached read never met an i-cache fill");
      end
      if (dut.l2_checker.failures != 0) begin
        fail($sformatf("%0d checker assertions failed", dut.l2_checker.failures));
      end
      if (errors == 0) $display("PASS tb_l2");
      else $display("FAIL tb_l2 with %0d errors", errors);
      $finish;
    end
  end

  // where the cycles of each phase go, sampled before each rising edge
  longint unsigned last_beat_cycle[L2_MSHRS];
  longint unsigned profile_busy[2];
  longint unsigned profile_waiting[2];
  longint unsigned profile_buffered[2];
  int unsigned profile_assembled[2];
  int unsigned profile_jobs[2];
  longint unsigned profile_job_wait[2];
  int unsigned profile_prefetch_drops[2];
  int unsigned profile_refused_writes[2];

  always @(posedge clk) begin
    int phase;
    phase = -1;
    if (bandwidth_mode && cycle > MixedStart - BandwidthWindow && cycle <= MixedStart) phase = 0;
    if (bandwidth_mode && cycle > Cycles - BandwidthWindow && cycle <= Cycles) phase = 1;
    if (dut.fill_buffer.line_done) last_beat_cycle[dut.fill_buffer.beat_mshr] = cycle;
    if (phase >= 0) begin
      for (int m = 0; m < L2_MSHRS; m++) begin
        if (dut.mshr_state[m] != dgf_l2_pkg::L2_MSHR_FREE) profile_busy[phase]++;
        if (dut.mshr_state[m] == dgf_l2_pkg::L2_MSHR_WAIT) profile_waiting[phase]++;
        if (dut.mshr_state[m] == dgf_l2_pkg::L2_MSHR_BUFFERED) profile_buffered[phase]++;
      end
      if (dut.buffer_bypass) profile_assembled[phase]++;
      if (dut.fill_buffer.read_valid_q && dut.fill_buffer.read_last_q) begin
        profile_jobs[phase]++;
        profile_job_wait[phase] += cycle - last_beat_cycle[dut.fill_buffer.read_mshr_q];
      end
      if (dut.pipe.prefetch_drop) profile_prefetch_drops[phase]++;
      if (dut.pipe.lookup && (dut.pipe.op_kind == dgf_l2_pkg::OP_PORT) &&
          (dut.pipe.op_kind_q == MEM_WRITE_LINE) && !dut.pipe.accept &&
          !(dut.pipe.write_miss && dut.pipe.victim_dirty)) begin
        profile_refused_writes[phase]++;
      end
    end
    if (bandwidth_mode && (cycle == MixedStart || cycle == Cycles)) begin
      phase = (cycle == Cycles) ? 1 : 0;
      $display(
          "tb_l2: bandwidth %s profile: miss registers busy %0.2f on average (%0.2f waiting for data, %0.2f in the fill buffer), %0d lines answered from the assembler and %0d by jobs (%0.2f cycles after the last beat on average), %0d far prefetches dropped, %0d write-back lookups refused",
          phase ? "with write-backs" : "reads only",
          real'(profile_busy[phase]) / BandwidthWindow,
          real'(profile_waiting[phase]) / BandwidthWindow,
          real'(profile_buffered[phase]) / BandwidthWindow, profile_assembled[phase],
          profile_jobs[phase],
          (profile_jobs[phase] != 0) ? real'(profile_job_wait[phase]) / profile_jobs[phase] : 0.0,
          profile_prefetch_drops[phase], profile_refused_writes[phase]);
    end
  end

endmodule
