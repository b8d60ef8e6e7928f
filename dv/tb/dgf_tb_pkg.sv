package dgf_tb_pkg;

  // memory map
  localparam logic [39:0] MainBase = 40'h00_8000_0000;
  localparam logic [39:0] MainSize = 40'h00_1000_0000;
  localparam logic [39:0] Main1Base = 40'h00_0000_0000;
  localparam logic [39:0] Main1Size = 40'h00_0000_0000;

  // test devices
  localparam logic [39:0] IoBase = 40'h00_1000_0000;
  localparam logic [39:0] ToHost = IoBase + 40'h00;
  localparam logic [39:0] FromHost = IoBase + 40'h08;
  localparam logic [39:0] IntControl = IoBase + 40'h10;
  localparam logic [39:0] MtimeCmp = IoBase + 40'h18;
  localparam logic [39:0] Mtime = IoBase + 40'h20;
  localparam logic [39:0] Console = IoBase + 40'h28;
  localparam logic [39:0] PerfReport = IoBase + 40'h30;
  localparam logic [39:0] IoRegsEnd = IoBase + 40'h38;
  localparam logic [39:0] OrderBase = IoBase + 40'h1000;
  localparam int OrderRegs = 512;

  // axi usage
  localparam int IdWidth = 5;
  localparam int AddrWidth = 40;
  localparam int DataWidth = 128;
  localparam int StrbWidth = DataWidth / 8;
  localparam int LineIds = 16;
  localparam logic [IdWidth-1:0] UncachedId = 5'd16;
  localparam logic [7:0] LineLen = 8'd3;
  localparam logic [2:0] LineSize = 3'd4;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;

  // interrupt causes
  localparam int CauseSupervisorSoftware = 1;
  localparam int CauseMachineSoftware = 3;
  localparam int CauseSupervisorTimer = 5;
  localparam int CauseMachineTimer = 7;
  localparam int CauseSupervisorExternal = 9;
  localparam int CauseMachineExternal = 11;
  localparam int CauseBusError = 16;
  localparam int CauseLoadAccessFault = 5;
  localparam int CauseFetchAccessFault = 1;
  localparam int CauseStoreAccessFault = 7;

  // mbuserr kinds
  localparam int BusErrorWriteBack = 1;
  localparam int BusErrorUncachedStore = 2;
  localparam int BusErrorStoreFill = 3;

  // reference model
  import "DPI-C" function int dgf_ref_init(
    input string elf_path,
    input longint unsigned reset_pc,
    input longint unsigned hart_id
  );
  import "DPI-C" function int dgf_ref_step(
    output longint unsigned pc,
    output int unsigned insn,
    output int trap,
    output longint unsigned cause,
    output longint unsigned tval,
    output int rd_valid,
    output int rd_fp,
    output int rd,
    output longint unsigned rd_value,
    output int mem_valid,
    output longint unsigned mem_paddr,
    output longint unsigned mem_data,
    output int mem_size,
    output int nondet,
    output longint unsigned next_pc
  );
  import "DPI-C" function int dgf_ref_interrupt(input longint unsigned cause);
  import "DPI-C" function int dgf_ref_exception(
    input longint unsigned cause,
    input longint unsigned tval
  );
  import "DPI-C" function void dgf_ref_set_rd(input longint unsigned value);
  import "DPI-C" function void dgf_ref_set_mip(input longint unsigned mip);
  import "DPI-C" function void dgf_ref_drop_reservation();
  import "DPI-C" function void dgf_ref_set_time(input longint unsigned mtime);
  import "DPI-C" function longint unsigned dgf_ref_read_reg(
    input int fp,
    input int index
  );
  import "DPI-C" function longint unsigned dgf_ref_read_csr(input int csr);
  import "DPI-C" function int dgf_ref_tohost(output longint unsigned value);
  import "DPI-C" function int dgf_ref_config(
    input longint unsigned main_base,
    input longint unsigned main_size,
    input longint unsigned main1_base,
    input longint unsigned main1_size
  );
  import "DPI-C" function void dgf_ref_set_buserr(
    input int kind,
    input longint unsigned paddr
  );

  // backing store
  import "DPI-C" function int dgf_tb_mem_load_hex(input string path);
  import "DPI-C" function int dgf_tb_mem_load_elf(input string path);
  import "DPI-C" function void dgf_tb_mem_clear();
  import "DPI-C" function longint unsigned dgf_tb_mem_read64(input longint unsigned addr);
  import "DPI-C" function void dgf_tb_mem_write64(
    input longint unsigned addr,
    input longint unsigned data,
    input byte unsigned strobe
  );

  typedef struct {
    longint unsigned cycle;
    logic [39:0]     addr;
    int              size;
    logic [63:0]     data;
    logic [1:0]      resp;
  } io_access_t;

  typedef struct {
    longint unsigned cycle;
    logic [39:0]     addr;
    int              size;
    logic [63:0]     data;
  } io_store_t;

  typedef struct {
    longint unsigned cycle;
    int              kind;
    logic [39:0]     addr;
  } write_error_t;

  // state shared by the bus model, the monitor and the top; declared values stand for a
  // run that starts every variable at random
  /* verilator lint_off PROCASSINIT */
  string program_name = "unknown";
  longint unsigned cycle = 0;
  longint unsigned mtime = 0;
  bit failed = 1'b0;
  string fail_reason = "";
  bit tohost_seen = 1'b0;
  logic [63:0] tohost_value = '0;
  bit bus_error_seen = 1'b0;

  // uncached reads returned on R, waiting for their load to retire
  io_access_t io_reads[$];

  // committed stores to I/O, waiting for their write on AW/W
  io_store_t io_stores[$];

  // write errors answered on the bus, until the core can have recorded them in mbuserr
  write_error_t write_errors[$];

  // lines whose fill was answered with an error, until a trap or mbuserr accounts for them
  logic [39:0] fill_errors[$];

  // device registers
  logic [63:0] io_regs[7];
  logic [63:0] order_regs[OrderRegs];
  logic [63:0] perf_count = '0;
  string console_line;
  int io_log_fd = 0;

  // bandwidth
  int unsigned bandwidth_window = 1000;
  longint unsigned bytes_moved = 0;
  longint unsigned bytes_peak = 0;
  longint unsigned bytes_read = 0;
  int unsigned reads_open = 0;
  int unsigned writes_open = 0;
  int unsigned reads_open_peak = 0;
  int unsigned writes_open_peak = 0;
  longint unsigned bytes_written = 0;

  function automatic void fail(string reason);
    if (!failed) begin
      failed = 1'b1;
      fail_reason = reason;
    end
    $display("tb: error at cycle %0d: %s", cycle, reason);
  endfunction

  function automatic bit in_main(logic [39:0] addr);
    return (addr >= MainBase && addr - MainBase < MainSize) ||
           (Main1Size != 0 && addr >= Main1Base && addr - Main1Base < Main1Size);
  endfunction

  function automatic bit is_device(logic [39:0] addr);
    return (addr >= IoBase && addr < IoRegsEnd) ||
           (addr >= OrderBase && addr < OrderBase + 40'(OrderRegs * 8));
  endfunction

  function automatic logic [63:0] size_mask(int size);
    return size >= 8 ? 64'hffff_ffff_ffff_ffff : (64'd1 << (size * 8)) - 64'd1;
  endfunction

  function automatic int io_index(logic [39:0] addr);
    return int'((addr - IoBase) >> 3);
  endfunction

  function automatic int order_index(logic [39:0] addr);
    return int'((addr - OrderBase) >> 3);
  endfunction

  function automatic void io_reset();
    int turn;
    foreach (io_regs[i]) io_regs[i] = '0;
    io_regs[io_index(MtimeCmp)] = '1;
    if ($value$plusargs("perf_turn=%d", turn)) io_regs[io_index(FromHost)] = 64'(turn + 1);
    foreach (order_regs[i]) order_regs[i] = '0;
    perf_count = 0;
    console_line = "";
    tohost_seen = 1'b0;
    tohost_value = '0;
    bus_error_seen = 1'b0;
    io_reads.delete();
    io_stores.delete();
    fill_errors.delete();
    write_errors.delete();
  endfunction

  function automatic void io_log(string kind, logic [39:0] addr, int size, logic [63:0] data);
    if (io_log_fd != 0) begin
      $fdisplay(io_log_fd, "%0d %s %010h %0d %016h", cycle, kind, addr, size, data);
    end
  endfunction

  // device read, right-aligned
  function automatic logic [63:0] io_read(logic [39:0] addr, int size);
    logic [39:0] reg_addr;
    logic [63:0] value;
    int shift;
    reg_addr = {addr[39:3], 3'b000};
    shift = int'(addr[2:0]) * 8;
    if (reg_addr >= OrderBase) begin
      value = order_regs[order_index(reg_addr)];
      io_log("read", addr, size, (value >> shift) & size_mask(size));
    end else if (reg_addr == Mtime) begin
      value = mtime;
    end else begin
      value = io_regs[io_index(reg_addr)];
    end
    return (value >> shift) & size_mask(size);
  endfunction

  // device write with its side effects
  function automatic void io_write(logic [39:0] addr, int size, logic [63:0] data);
    logic [39:0] reg_addr;
    logic [63:0] mask;
    logic [63:0] value;
    int shift;
    reg_addr = {addr[39:3], 3'b000};
    shift = int'(addr[2:0]) * 8;
    mask = size_mask(size) << shift;
    if (reg_addr >= OrderBase) begin
      io_log("write", addr, size, data & size_mask(size));
      value = order_regs[order_index(reg_addr)];
      order_regs[order_index(reg_addr)] = (value & ~mask) | ((data << shift) & mask);
      return;
    end
    if (reg_addr == Mtime) return;
    value = io_regs[io_index(reg_addr)];
    value = (value & ~mask) | ((data << shift) & mask);
    io_regs[io_index(reg_addr)] = value;
    case (reg_addr)
      ToHost: begin
        if (!tohost_seen) begin
          tohost_seen  = 1'b1;
          tohost_value = value;
        end
      end
      Console: begin
        if (mask[7:0] != 0) begin
          if (value[7:0] == 8'h0a) begin
            $display("%s", console_line);
            console_line = "";
          end else begin
            console_line = {console_line, string'(value[7:0])};
          end
        end
      end
      PerfReport: begin
        $display("perf %0d: %0d", perf_count, value);
        $display("perf-axi %0d: read=%0d write=%0d", perf_count, bytes_read, bytes_written);
        perf_count++;
      end
      default: ;
    endcase
  endfunction

  function automatic void console_flush();
    if (console_line.len() != 0) begin
      $display("%s", console_line);
      console_line = "";
    end
  endfunction

  function automatic string base_name(string path);
    int start;
    start = 0;
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "/") start = i + 1;
    end
    return path.substr(start, path.len() - 1);
  endfunction

endpackage
