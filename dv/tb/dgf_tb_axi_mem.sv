/* verilator coverage_off */
// clocked processes update queues and shared state in order, as testbench code does
/* verilator lint_off BLKSEQ */
module dgf_tb_axi_mem
  import dgf_tb_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [  IdWidth-1:0] axi_awid,
    input  logic [AddrWidth-1:0] axi_awaddr,
    input  logic [          7:0] axi_awlen,
    input  logic [          2:0] axi_awsize,
    input  logic [          1:0] axi_awburst,
    input  logic                 axi_awlock,
    input  logic [          3:0] axi_awcache,
    input  logic [          2:0] axi_awprot,
    input  logic                 axi_awvalid,
    output logic                 axi_awready,
    input  logic [DataWidth-1:0] axi_wdata,
    input  logic [StrbWidth-1:0] axi_wstrb,
    input  logic                 axi_wlast,
    input  logic                 axi_wvalid,
    output logic                 axi_wready,
    output logic [  IdWidth-1:0] axi_bid,
    output logic [          1:0] axi_bresp,
    output logic                 axi_bvalid,
    input  logic                 axi_bready,
    input  logic [  IdWidth-1:0] axi_arid,
    input  logic [AddrWidth-1:0] axi_araddr,
    input  logic [          7:0] axi_arlen,
    input  logic [          2:0] axi_arsize,
    input  logic [          1:0] axi_arburst,
    input  logic                 axi_arlock,
    input  logic [          3:0] axi_arcache,
    input  logic [          2:0] axi_arprot,
    input  logic                 axi_arvalid,
    output logic                 axi_arready,
    output logic [  IdWidth-1:0] axi_rid,
    output logic [DataWidth-1:0] axi_rdata,
    output logic [          1:0] axi_rresp,
    output logic                 axi_rlast,
    output logic                 axi_rvalid,
    input  logic                 axi_rready,
    output logic                 b_held,
    output logic                 busy
);

  localparam int MaxBeats = 4;

  typedef struct {
    logic [IdWidth-1:0]   id;
    logic [AddrWidth-1:0] addr;
    logic [7:0]           len;
    logic [2:0]           size;
    logic [1:0]           resp;
    longint unsigned      due;
  } request_t;

  typedef struct {
    int                   beats;
    logic [DataWidth-1:0] data[MaxBeats];
    logic [StrbWidth-1:0] strb[MaxBeats];
  } write_data_t;

  typedef struct {
    request_t        request;
    write_data_t     payload;
    longint unsigned issued;
  } write_t;

  // knobs
  int unsigned            latency_min = 10;
  int unsigned            latency_max = 40;
  int unsigned            slow_latency = 0;
  logic            [39:0] slow_lo = '0;
  logic            [39:0] slow_hi = '0;
  int unsigned            stall_ar = 0;
  int unsigned            stall_aw = 0;
  int unsigned            stall_w = 0;
  int unsigned            stall_r = 0;
  int unsigned            stall_b = 0;
  bit                     reorder = 1'b1;
  logic            [39:0] error_lo = '0;
  logic            [39:0] error_hi = '0;
  int unsigned            error_permille = 0;
  bit                     error_reads = 1'b1;
  bit                     error_writes = 1'b1;
  logic            [ 1:0] error_resp = RespSlverr;
  int unsigned            error_limit = 0;
  int unsigned            error_b_delays          [$];
  int                     error_b_turn = 0;

  // state
  request_t               reads                   [$];
  request_t               read_now;
  int                     read_beat;
  bit                     read_busy;
  request_t               write_requests          [$];
  write_data_t            write_bursts            [$];
  write_data_t            write_collect;
  write_t                 writes                  [$];
  write_t                 write_now;
  int                     uncached_writes_open;
  int unsigned            errors_injected = 0;
  longint unsigned        window_cycles;
  longint unsigned        window_start;
  longint unsigned        read_bytes;
  longint unsigned        write_bytes;

  logic                   ar_ready_q;
  logic                   aw_ready_q;
  logic                   w_ready_q;
  logic                   r_valid_q;
  logic                   b_valid_q;
  logic                   b_held_q;

  initial begin
    int unsigned value;
    string text;
    if ($value$plusargs("mem_latency=%d", value)) begin
      latency_min = value;
      latency_max = value;
    end
    void'($value$plusargs("mem_latency_min=%d", latency_min));
    void'($value$plusargs("mem_latency_max=%d", latency_max));
    if (latency_min < 1) latency_min = 1;
    if (latency_max < latency_min) latency_max = latency_min;
    void'($value$plusargs("mem_slow_lo=%h", slow_lo));
    void'($value$plusargs("mem_slow_hi=%h", slow_hi));
    void'($value$plusargs("mem_slow_latency=%d", slow_latency));
    if ($value$plusargs("backpressure=%d", value)) begin
      stall_ar = value;
      stall_aw = value;
      stall_w  = value;
      stall_r  = value;
      stall_b  = value;
    end
    void'($value$plusargs("stall_ar=%d", stall_ar));
    void'($value$plusargs("stall_aw=%d", stall_aw));
    void'($value$plusargs("stall_w=%d", stall_w));
    void'($value$plusargs("stall_r=%d", stall_r));
    void'($value$plusargs("stall_b=%d", stall_b));
    if ($value$plusargs("mem_reorder=%d", value)) reorder = value != 0;
    void'($value$plusargs("axi_error_lo=%h", error_lo));
    void'($value$plusargs("axi_error_hi=%h", error_hi));
    void'($value$plusargs("axi_error_permille=%d", error_permille));
    void'($value$plusargs("axi_error_limit=%d", error_limit));
    if ($value$plusargs("axi_error_reads=%d", value)) error_reads = value != 0;
    if ($value$plusargs("axi_error_writes=%d", value)) error_writes = value != 0;
    if ($value$plusargs("axi_error_resp=%s", text)) begin
      if (text == "decerr") error_resp = RespDecerr;
      else if (text == "slverr") error_resp = RespSlverr;
      else $fatal(1, "tb: +axi_error_resp must be slverr or decerr");
    end
    // a tb-args line passes through a make call, which splits it at commas, so colons work too
    if ($value$plusargs("axi_error_b_delays=%s", text)) begin
      value = 0;
      for (int i = 0; i <= text.len(); i++) begin
        if (i == text.len() || text[i] == "," || text[i] == ":") begin
          error_b_delays.push_back(value < 1 ? 1 : value);
          value = 0;
        end else if (text[i] >= "0" && text[i] <= "9") begin
          value = value * 10 + int'(text[i]) - int'("0");
        end else begin
          $fatal(1, "tb: +axi_error_b_delays must be cycle counts separated by commas or colons");
        end
      end
    end
  end

  function automatic bit chance(int unsigned percent);
    return percent != 0 && $urandom_range(99) < percent;
  endfunction

  function automatic longint unsigned latency(logic [39:0] addr);
    longint unsigned cycles;
    cycles = longint'($urandom_range(latency_max, latency_min));
    if (slow_latency != 0 && addr >= slow_lo && addr < slow_hi) cycles += longint'(slow_latency);
    return cycles;
  endfunction

  // decode, then inject errors
  function automatic logic [1:0] response(logic [IdWidth-1:0] id, logic [39:0] addr, bit is_write);
    logic [1:0] resp;
    if (int'(id) < LineIds) begin
      if (!in_main(addr)) fail($sformatf("line transfer to %010h outside main memory", addr));
      resp = in_main(addr) ? RespOkay : RespDecerr;
    end else begin
      if (in_main(addr)) fail($sformatf("uncached transfer to main memory at %010h", addr));
      resp = is_device(addr) ? RespOkay : RespDecerr;
    end
    // an explicit range also overrides the decode error of an address that no device decodes
    if ((resp == RespOkay || error_hi != 0) && error_permille != 0 &&
        (is_write ? error_writes : error_reads) &&
        (error_hi == 0 || (addr >= error_lo && addr < error_hi)) &&
        (error_limit == 0 || errors_injected < error_limit) &&
        $urandom_range(
            999
        ) < error_permille) begin
      resp = error_resp;
      errors_injected++;
    end
    return resp;
  endfunction

  function automatic logic [DataWidth-1:0] noise();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [DataWidth-1:0] read_beat_data(request_t request, int beat);
    logic [DataWidth-1:0] data;
    logic [39:0] addr;
    logic [63:0] value;
    int bytes;
    if (request.resp != RespOkay) return noise();
    if (int'(request.id) < LineIds) begin
      addr = request.addr + 40'(beat * StrbWidth);
      data[63:0] = dgf_tb_mem_read64(64'(addr));
      data[127:64] = dgf_tb_mem_read64(64'(addr + 40'd8));
      return data;
    end
    bytes = 1 << request.size;
    value = io_read(request.addr, bytes);
    data  = noise();
    for (int i = 0; i < bytes; i++) data[(int'(request.addr[3:0])+i)*8+:8] = value[i*8+:8];
    return data;
  endfunction

  // an uncached write must be the oldest committed I/O store, with the same bytes; the
  // comparison waits for the response so a store reported in the cycle of its request is seen
  function automatic void match_store(write_t write);
    logic [StrbWidth-1:0] strobe;
    logic [63:0] data;
    int bytes;
    int offset;
    io_store_t store;
    bytes  = 1 << write.request.size;
    offset = int'(write.request.addr[3:0]);
    strobe = StrbWidth'(((1 << bytes) - 1) << offset);
    data   = '0;
    for (int i = 0; i < bytes; i++) data[i*8+:8] = write.payload.data[0][(offset+i)*8+:8];
    if (write.payload.strb[0] != strobe) begin
      fail($sformatf(
           "uncached write to %010h size %0d has strobe %04h, expected %04h",
           write.request.addr,
           bytes,
           write.payload.strb[0],
           strobe
           ));
    end
    if (io_stores.size() == 0 || io_stores[0].cycle > write.issued) begin
      fail($sformatf(
           "uncached write to %010h data %016h with no committed store ahead of it",
           write.request.addr,
           data
           ));
      return;
    end
    store = io_stores.pop_front();
    if (store.addr != write.request.addr || store.size != bytes || (store.data & size_mask(
            bytes
        )) != data) begin
      fail($sformatf(
           {
             "uncached write out of program order or changed: bus %010h size %0d data %016h, ",
             "oldest committed store %010h size %0d data %016h"
           },
           write.request.addr,
           bytes,
           data,
           store.addr,
           store.size,
           store.data & size_mask(
               bytes
           )
           ));
    end
  endfunction

  // takes effect when the response is presented
  function automatic void perform_write(write_t write);
    logic [39:0] addr;
    logic [63:0] value;
    int bytes;
    int offset;
    if (write.request.resp != RespOkay) begin
      // the core records it in mbuserr, which the model cannot see for itself
      bus_error_seen = 1'b1;
      write_errors.push_back('{cycle,
                              int'(write.request.id) < LineIds ?
                                  BusErrorWriteBack : BusErrorUncachedStore,
                              write.request.addr});
      if (is_device(write.request.addr))
        io_log("write-error", write.request.addr, 1 << write.request.size, '0);
      return;
    end
    if (int'(write.request.id) < LineIds) begin
      for (int beat = 0; beat < write.payload.beats; beat++) begin
        addr = write.request.addr + 40'(beat * StrbWidth);
        dgf_tb_mem_write64(64'(addr), write.payload.data[beat][63:0],
                           write.payload.strb[beat][7:0]);
        dgf_tb_mem_write64(64'(addr + 40'd8), write.payload.data[beat][127:64],
                           write.payload.strb[beat][15:8]);
      end
      return;
    end
    bytes  = 1 << write.request.size;
    offset = int'(write.request.addr[3:0]);
    value  = '0;
    for (int i = 0; i < bytes; i++) value[i*8+:8] = write.payload.data[0][(offset+i)*8+:8];
    io_write(write.request.addr, bytes, value);
  endfunction

  // oldest waiting entry of each id is eligible once due
  function automatic int pick_read();
    int candidates[$];
    bit [LineIds:0] seen;
    seen = '0;
    foreach (reads[i]) begin
      if (!seen[reads[i].id] && reads[i].due <= cycle) candidates.push_back(i);
      seen[reads[i].id] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    return reorder ? candidates[$urandom_range(candidates.size()-1)] : candidates[0];
  endfunction

  function automatic bit write_due();
    bit [LineIds:0] seen;
    seen = '0;
    foreach (writes[i]) begin
      if (!seen[writes[i].request.id] && writes[i].request.due <= cycle) return 1'b1;
      seen[writes[i].request.id] = 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int pick_write();
    int candidates[$];
    bit [LineIds:0] seen;
    seen = '0;
    foreach (writes[i]) begin
      if (!seen[writes[i].request.id] && writes[i].request.due <= cycle) candidates.push_back(i);
      seen[writes[i].request.id] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    return reorder ? candidates[$urandom_range(candidates.size()-1)] : candidates[0];
  endfunction

  assign axi_arready = rst_n && ar_ready_q;
  assign axi_awready = rst_n && aw_ready_q;
  assign axi_wready  = rst_n && w_ready_q;
  assign axi_rvalid  = rst_n && r_valid_q;
  assign axi_bvalid  = rst_n && b_valid_q;
  assign b_held      = rst_n && b_held_q;

  // read channels
  always @(posedge clk) begin
    request_t request;
    int pick;
    int beat_bytes;
    if (!rst_n) begin
      read_bytes = 0;
      reads.delete();
      read_busy = 1'b0;
      read_beat = 0;
      r_valid_q <= 1'b0;
      ar_ready_q <= !chance(stall_ar);
      axi_rid <= '0;
      axi_rdata <= '0;
      axi_rresp <= RespOkay;
      axi_rlast <= 1'b0;
    end else begin
      // beat taken
      if (r_valid_q && axi_rready) begin
        beat_bytes = int'(read_now.id) < LineIds ? StrbWidth : 1 << read_now.size;
        read_bytes += longint'(beat_bytes);
        if (read_beat == int'(read_now.len)) begin
          read_busy = 1'b0;
          if (read_now.id == UncachedId) begin
            io_reads.push_back(
                '{cycle, read_now.addr, 1 << read_now.size,
                64'(axi_rdata >> (8 * int'(read_now.addr[3:0]))) & size_mask(1 << read_now.size),
                read_now.resp});
            if (read_now.resp != RespOkay && is_device(read_now.addr)) begin
              io_log("read-error", read_now.addr, 1 << read_now.size, '0);
            end
          end
        end else begin
          read_beat++;
        end
      end

      // request taken
      if (axi_arvalid && ar_ready_q) begin
        request.id   = axi_arid;
        request.addr = axi_araddr;
        request.len  = axi_arlen;
        request.size = axi_arsize;
        request.resp = response(axi_arid, axi_araddr, 1'b0);
        request.due  = cycle + latency(axi_araddr);
        if (axi_arid == UncachedId && uncached_writes_open != 0) begin
          fail($sformatf(
               "uncached read of %010h issued while %0d uncached write(s) await their response",
               axi_araddr,
               uncached_writes_open
               ));
        end
        if (int'(axi_arid) < LineIds && request.resp != RespOkay) begin
          bus_error_seen = 1'b1;
          fill_errors.push_back(axi_araddr);
        end
        reads.push_back(request);
      end

      // next beat
      if (!r_valid_q || axi_rready) begin
        r_valid_q <= 1'b0;
        if (read_busy) begin
          if (!chance(stall_r)) begin
            r_valid_q <= 1'b1;
            axi_rdata <= read_beat_data(read_now, read_beat);
            axi_rlast <= read_beat == int'(read_now.len);
          end
        end else if (!chance(stall_r)) begin
          pick = pick_read();
          if (pick >= 0) begin
            read_now = reads[pick];
            reads.delete(pick);
            read_busy = 1'b1;
            read_beat = 0;
            r_valid_q <= 1'b1;
            axi_rid   <= read_now.id;
            axi_rresp <= read_now.resp;
            axi_rdata <= read_beat_data(read_now, 0);
            axi_rlast <= read_now.len == 0;
          end
        end
      end

      ar_ready_q <= !chance(stall_ar);
    end
  end

  // write channels
  always @(posedge clk) begin
    request_t request;
    write_t write;
    int pick;
    if (!rst_n) begin
      write_bytes = 0;
      write_requests.delete();
      write_bursts.delete();
      writes.delete();
      write_collect.beats  = 0;
      uncached_writes_open = 0;
      b_valid_q <= 1'b0;
      b_held_q <= 1'b0;
      aw_ready_q <= !chance(stall_aw);
      w_ready_q <= !chance(stall_w);
      axi_bid <= '0;
      axi_bresp <= RespOkay;
    end else begin
      // response taken
      if (b_valid_q && axi_bready) begin
        if (write_now.request.id == UncachedId) uncached_writes_open--;
      end

      // address taken
      if (axi_awvalid && aw_ready_q) begin
        request.id   = axi_awid;
        request.addr = axi_awaddr;
        request.len  = axi_awlen;
        request.size = axi_awsize;
        request.resp = RespOkay;
        request.due  = 0;
        if (axi_awid == UncachedId) uncached_writes_open++;
        write_requests.push_back(request);
      end

      // data taken
      if (axi_wvalid && w_ready_q) begin
        write_bytes += longint'($countones(axi_wstrb));
        if (write_collect.beats < MaxBeats) begin
          write_collect.data[write_collect.beats] = axi_wdata;
          write_collect.strb[write_collect.beats] = axi_wstrb;
        end
        write_collect.beats++;
        if (axi_wlast) begin
          write_bursts.push_back(write_collect);
          write_collect.beats = 0;
        end
      end

      // pair addresses with data in order
      while (write_requests.size() != 0 && write_bursts.size() != 0) begin
        write.request = write_requests.pop_front();
        write.payload = write_bursts.pop_front();
        if (write.payload.beats != int'(write.request.len) + 1) begin
          fail($sformatf(
               "write to %010h id %0d has %0d data beats for awlen %0d",
               write.request.addr,
               write.request.id,
               write.payload.beats,
               write.request.len
               ));
          continue;
        end
        write.request.resp = response(write.request.id, write.request.addr, 1'b1);
        write.request.due = cycle + latency(write.request.addr);
        // the failed write's response is accepted that many cycles after its last data beat
        if (write.request.resp != RespOkay && error_b_delays.size() != 0) begin
          write.request.due = cycle + longint'(error_b_delays[error_b_turn]) - 1;
          error_b_turn = (error_b_turn + 1) % error_b_delays.size();
        end
        write.issued = cycle;
        writes.push_back(write);
      end

      // next response, or a due one held back by the stall option
      b_held_q <= 1'b0;
      if (!b_valid_q || axi_bready) begin
        b_valid_q <= 1'b0;
        if (chance(stall_b)) begin
          b_held_q <= write_due();
        end else begin
          pick = pick_write();
          if (pick >= 0) begin
            write_now = writes[pick];
            writes.delete(pick);
            if (write_now.request.id == UncachedId) match_store(write_now);
            perform_write(write_now);
            b_valid_q <= 1'b1;
            axi_bid   <= write_now.request.id;
            axi_bresp <= write_now.request.resp;
          end
        end
      end

      aw_ready_q <= !chance(stall_aw);
      w_ready_q  <= !chance(stall_w);
    end
  end

  // bandwidth windows
  always @(posedge clk) begin
    if (!rst_n) begin
      window_cycles = 0;
      window_start = 0;
      bytes_moved = 0;
      bytes_peak = 0;
    end else begin
      bytes_moved = read_bytes + write_bytes;
      bytes_read = read_bytes;
      bytes_written = write_bytes;
      window_cycles++;
      if (window_cycles == longint'(bandwidth_window)) begin
        if (bytes_moved - window_start > bytes_peak) bytes_peak = bytes_moved - window_start;
        window_start  = bytes_moved;
        window_cycles = 0;
      end
    end
  end

  // anything in flight, one cycle late
  always @(posedge clk) begin
    reads_open = reads.size() + int'(read_busy);
    writes_open = write_requests.size() + writes.size() + int'(b_valid_q);
    if (reads_open > reads_open_peak) reads_open_peak = reads_open;
    if (writes_open > writes_open_peak) writes_open_peak = writes_open;
    busy <= reads.size() != 0 || read_busy || write_requests.size() != 0 ||
           write_bursts.size() != 0 || writes.size() != 0 || b_valid_q || write_collect.beats != 0;
  end

  // unused request fields are checked by the protocol checker
  logic unused;
  assign unused = ^{axi_awburst, axi_awlock, axi_awcache, axi_awprot, axi_arburst, axi_arlock,
                    axi_arcache, axi_arprot};

endmodule
/* verilator lint_on BLKSEQ */
/* verilator coverage_on */
