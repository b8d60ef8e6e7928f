module tb_rob;
  import dgf_pkg::*;

  parameter int CYCLES = 400000;
  localparam int IrqPatience = 400;
  // a csr write takes effect two cycles after its micro-op completes and two before its commit shows
  localparam int CompletionToWrite = 2;
  localparam int CsrWriteToCommit = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic msip = 1'b0;
  logic mtip = 1'b0;
  logic meip = 1'b0;
  logic seip = 1'b0;
  logic [63:0] mtime = '0;
  logic [63:0] hart_id = 64'h5;

  always #5 clk = ~clk;

  dgf_rob_alloc_if rob_alloc ();
  dgf_complete_if done_alu0 ();
  dgf_complete_if done_alu1 ();
  dgf_complete_if done_alubr ();
  dgf_complete_if done_muldiv ();
  dgf_complete_if done_ld ();
  dgf_complete_if done_st ();
  dgf_complete_if done_fp0 ();
  dgf_complete_if done_fp1 ();
  dgf_branch_if branch ();
  dgf_commit_if commit ();
  dgf_flush_if flush ();
  dgf_csr_if csr ();
  dgf_csr_access_if csr_access ();
  dgf_fence_if fence ();
  dgf_buserr_if dcache_buserr ();
  dgf_buserr_if l2_buserr ();
  dgf_event_if events ();
  dgf_trace_if trace ();

  dgf_rob dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .rob_alloc    (rob_alloc.rob),
      .done_alu0    (done_alu0.rob_side),
      .done_alu1    (done_alu1.rob_side),
      .done_alubr   (done_alubr.rob_side),
      .done_muldiv  (done_muldiv.rob_side),
      .done_ld      (done_ld.rob_side),
      .done_st      (done_st.rob_side),
      .done_fp0     (done_fp0.rob_side),
      .done_fp1     (done_fp1.rob_side),
      .branch       (branch.sink),
      .commit       (commit.rob),
      .flush        (flush.rob),
      .csr          (csr.rob),
      .csr_access   (csr_access.rob),
      .fence        (fence.rob),
      .dcache_buserr(dcache_buserr.rob),
      .l2_buserr    (l2_buserr.rob),
      .events       (events.rob),
      .trace        (trace.rob),
      .msip         (msip),
      .mtip         (mtip),
      .meip         (meip),
      .seip         (seip),
      .mtime        (mtime),
      .hart_id      (hart_id)
  );

  // operation kinds of the stimulus
  typedef enum int {
    OP_PLAIN,
    OP_ZERO,
    OP_LOAD,
    OP_STORE,
    OP_FP,
    OP_BRANCH,
    OP_FAULT,
    OP_CSR,
    OP_ECALL,
    OP_EBREAK,
    OP_MRET,
    OP_SRET,
    OP_WFI,
    OP_FENCE,
    OP_FENCE_I,
    OP_SFENCE,
    OP_AMO,
    OP_LR
  } op_kind_e;

  typedef struct packed {
    rob_id_t    rob;
    uop_part_e  part;
    exc_t       exc;
    xlen_t      tval;
    logic [4:0] fflags;
    logic       replay;
  } complete_t;

  class rob_op;
    op_kind_e        kind;
    rob_id_t         id;
    logic     [47:0] pc;
    logic     [31:0] insn;
    logic     [31:0] insn2;
    bit              rvc;
    bit              fused;
    bit              rvc2;
    bit              rd_valid;
    bit              rd_fp;
    logic     [ 4:0] rd;
    logic     [ 7:0] pdst;
    logic     [ 7:0] old_pdst;
    bit              record;
    bit              two_parts;
    bit              at_head;
    int              port;
    int              due_first;
    int              due_second;
    bit              sent_first;
    bit              sent_second;
    bit              exc;
    logic     [ 4:0] cause;
    logic     [63:0] tval;
    bit              replay;
    bit              replay_sent;
    logic     [ 4:0] fflags;
    bit              mispredict;
    bit              fault_upper;
    logic     [11:0] csr_addr;
    int              csr_op;
    logic     [63:0] operand;
    bit              csr_writes;
    bit              head_started;
    logic     [63:0] read_value;
    int              read_cycle;
    int              write_cycle;
    logic     [ 1:0] buserr_before;
    logic     [ 1:0] buserr_at_read;
    int              buserr_between_odds;
    logic     [ 1:0] buserr_at_write;
    logic     [ 1:0] buserr_after;
  endclass

  rob_op program_order[$];
  int errors = 0;
  int cycle = 0;
  int commits = 0;
  int traps = 0;
  int interrupts = 0;
  int flushes = 0;
  int mispredicts = 0;
  int csr_reads = 0;
  int replays = 0;
  int full_cycles = 0;

  // mbuserr writes by VALID at the read and by where in the window an error fell
  typedef enum int {
    AT_READ,
    BETWEEN,
    AT_WRITE
  } window_place_e;
  int buserr_first[2][3];
  int buserr_second[2][3];
  int buserr_both[2][3];
  int buserr_after_write = 0;

  // counter writes confirmed by a later read, by target and form
  typedef enum int {
    WRITE_PLAIN,
    SET_NOTHING,
    SET_MASK,
    CLEAR_NOTHING,
    CLEAR_MASK,
    WRITE_INHIBITED
  } counter_case_e;
  localparam int CounterCases = 6;
  int counter_checked[2][CounterCases];
  int counter_window_events = 0;

  task automatic fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endtask

  // architectural model of the checked csrs
  priv_e        m_priv;
  logic  [63:0] m_mstatus;
  logic  [63:0] m_medeleg;
  logic  [63:0] m_mideleg;
  logic  [63:0] m_mie;
  logic  [63:0] m_mip_soft;
  logic  [63:0] m_mtvec;
  logic  [63:0] m_stvec;
  logic  [63:0] m_mscratch;
  logic  [63:0] m_sscratch;
  logic  [63:0] m_mepc;
  logic  [63:0] m_sepc;
  logic  [63:0] m_mcause;
  logic  [63:0] m_scause;
  logic  [63:0] m_mtval;
  logic  [63:0] m_stval;
  logic  [63:0] m_satp;
  logic  [63:0] m_mcounteren;
  logic  [63:0] m_scounteren;
  logic  [63:0] m_countinhibit;
  logic  [63:0] m_fflags;
  logic  [63:0] m_frm;
  logic  [63:0] m_minstret;
  logic  [63:0] m_pmpcfg0;
  logic  [63:0] m_pmpaddr0;
  logic  [63:0] m_menvcfg;
  logic  [63:0] m_mcycle;
  logic  [63:0] m_mhpmcounter     [3:8];
  logic  [63:0] m_mhpmevent       [3:8];
  logic  [63:0] m_counter_written;
  logic  [63:0] m_counter_traced;
  logic  [63:0] m_mbuserr;
  logic  [63:0] m_mbuserr_written;

  localparam logic [63:0] MstatusWritable = 64'h0000_0000_007E_79AA;
  localparam logic [63:0] SstatusWritable = 64'h0000_0000_000C_6122;
  localparam logic [63:0] SstatusVisible = 64'h8000_0003_000C_6122;

  function automatic void model_reset();
    m_priv         = PRIV_M;
    m_mstatus      = 64'h0000_000A_0000_0000;
    m_medeleg      = '0;
    m_mideleg      = '0;
    m_mie          = '0;
    m_mip_soft     = '0;
    m_mtvec        = '0;
    m_stvec        = '0;
    m_mscratch     = '0;
    m_sscratch     = '0;
    m_mepc         = '0;
    m_sepc         = '0;
    m_mcause       = '0;
    m_scause       = '0;
    m_mtval        = '0;
    m_stval        = '0;
    m_satp         = '0;
    m_mcounteren   = '0;
    m_scounteren   = '0;
    m_countinhibit = '0;
    m_fflags       = '0;
    m_frm          = '0;
    m_minstret     = '0;
    m_pmpcfg0      = '0;
    m_pmpaddr0     = '0;
    m_menvcfg      = 64'h2000_0000_0000_0000;
    m_mcycle       = '0;
    foreach (m_mhpmcounter[n]) m_mhpmcounter[n] = '0;
    foreach (m_mhpmevent[n]) m_mhpmevent[n] = '0;
    m_mbuserr = '0;
  endfunction

  // interrupt lines as the csr file sees them, with the time they last changed
  logic [63:0] line_bits;
  int          lines_changed = 0;

  always_comb begin
    line_bits     = '0;
    line_bits[3]  = msip;
    line_bits[7]  = mtip;
    line_bits[11] = meip;
    line_bits[9]  = seip;
  end

  function automatic logic [63:0] model_mip();
    return m_mip_soft | line_bits | (64'(m_mbuserr[63]) << 16);
  endfunction

  function automatic logic [63:0] mstatus_read();
    logic [63:0] value = m_mstatus;
    value[63] = (value[14:13] == 2'b11);
    return value;
  endfunction

  function automatic bit csr_exists(logic [11:0] a);
    case (a)
      12'h001, 12'h002, 12'h003, 12'h100, 12'h104, 12'h105, 12'h106, 12'h140, 12'h141, 12'h142,
      12'h143, 12'h144, 12'h180, 12'h300, 12'h301, 12'h302, 12'h303, 12'h304, 12'h305, 12'h306,
      12'h30A, 12'h320, 12'h323, 12'h340, 12'h341, 12'h342, 12'h343, 12'h344, 12'h3A0, 12'h3B0,
      12'h7C0, 12'hB02, 12'hC02, 12'hF14, 12'h324, 12'h325, 12'h326, 12'h327, 12'h328, 12'h329,
      12'hB00, 12'hB03, 12'hB04, 12'hB05, 12'hB06, 12'hB07, 12'hB08, 12'hB09, 12'hC00, 12'hC03,
      12'hC04, 12'hC05, 12'hC06, 12'hC07, 12'hC08:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic bit csr_allowed(logic [11:0] a, bit write);
    if (!csr_exists(a)) return 1'b0;
    if (2'(m_priv) < a[9:8]) return 1'b0;
    if (write && a[11:10] == 2'b11) return 1'b0;
    if (a == 12'h180 && m_priv == PRIV_S && m_mstatus[20]) return 1'b0;
    if (a <= 12'h003 && m_mstatus[14:13] == 2'b00) return 1'b0;
    if (a[11:5] == 7'b1100_000) begin
      if (m_priv != PRIV_M && !m_mcounteren[a[4:0]]) return 1'b0;
      if (m_priv == PRIV_U && !m_scounteren[a[4:0]]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [63:0] csr_value(logic [11:0] a);
    case (a)
      12'h001: return m_fflags;
      12'h002: return m_frm;
      12'h003: return (m_frm << 5) | m_fflags;
      12'h100: return mstatus_read() & SstatusVisible;
      12'h104: return m_mie & m_mideleg;
      12'h105: return m_stvec;
      12'h106: return m_scounteren;
      12'h140: return m_sscratch;
      12'h141: return m_sepc;
      12'h142: return m_scause;
      12'h143: return m_stval;
      12'h144: return model_mip() & m_mideleg;
      12'h180: return m_satp;
      12'h300: return mstatus_read();
      12'h301: return 64'h8000_0000_0014_112D;
      12'h302: return m_medeleg;
      12'h303: return m_mideleg;
      12'h304: return m_mie;
      12'h305: return m_mtvec;
      12'h306: return m_mcounteren;
      12'h30A: return m_menvcfg;
      12'h320: return m_countinhibit;
      12'h323, 12'h324, 12'h325, 12'h326, 12'h327, 12'h328: return m_mhpmevent[a[3:0]];
      12'h340: return m_mscratch;
      12'h341: return m_mepc;
      12'h342: return m_mcause;
      12'h343: return m_mtval;
      12'h344: return model_mip();
      12'h3A0: return m_pmpcfg0;
      12'h3B0: return (m_pmpcfg0[4:3] == 2'b11) ? (m_pmpaddr0 | 64'h1FF) : (m_pmpaddr0 & ~64'h3FF);
      12'h7C0: return m_mbuserr;
      12'hB02, 12'hC02: return m_minstret;
      12'hB00, 12'hC00: return m_mcycle;
      12'hB03, 12'hB04, 12'hB05, 12'hB06, 12'hB07, 12'hB08, 12'hC03, 12'hC04, 12'hC05, 12'hC06,
      12'hC07, 12'hC08:
      return m_mhpmcounter[a[3:0]];
      12'hF14: return hart_id;
      default: return '0;
    endcase
  endfunction

  function automatic logic [7:0] pmp_legal(logic [7:0] value);
    logic [7:0] cfg = value & 8'h9F;
    if (cfg[4:3] == 2'b10) cfg[4:3] = 2'b11;
    if (!cfg[0]) cfg[1] = 1'b0;
    return cfg;
  endfunction

  function automatic void csr_write(logic [11:0] a, logic [63:0] v);
    case (a)
      12'h001: begin
        m_fflags = v & 64'h1F;
        m_mstatus[14:13] = 2'b11;
      end
      12'h002: begin
        m_frm = v & 64'h7;
        m_mstatus[14:13] = 2'b11;
      end
      12'h003: begin
        m_fflags = v & 64'h1F;
        m_frm = (v >> 5) & 64'h7;
        m_mstatus[14:13] = 2'b11;
      end
      12'h100: m_mstatus = (m_mstatus & ~SstatusWritable) | (v & SstatusWritable);
      12'h104: m_mie = (m_mie & ~m_mideleg) | (v & m_mideleg);
      12'h105: m_stvec = v & ~64'h2;
      12'h106: m_scounteren = v & 64'hFFFF_FFFF;
      12'h140: m_sscratch = v;
      12'h141: m_sepc = v & ~64'h1;
      12'h142: m_scause = v;
      12'h143: m_stval = v;
      12'h144: begin
        if (m_mideleg[1]) m_mip_soft[1] = v[1];
      end
      12'h180: begin
        if (v[63:60] == 0 || v[63:60] == 8 || v[63:60] == 9) begin
          m_satp = v & 64'hF000_0000_0000_0000 | v & (64'hFFFF << 44) | v & 64'hFFF_FFFF;
        end
      end
      12'h300: begin
        m_mstatus = (m_mstatus & ~MstatusWritable) | (v & MstatusWritable);
        if (m_mstatus[12:11] == 2'b10) m_mstatus[12:11] = 2'b00;
      end
      12'h302: m_medeleg = v & 64'hB3FF;
      12'h303: m_mideleg = v & 64'h222;
      12'h304: m_mie = v & 64'h1_0AAA;
      12'h305: m_mtvec = v & ~64'h2;
      12'h306: m_mcounteren = v & 64'hFFFF_FFFF;
      12'h30A: m_menvcfg = v & 64'h2000_0000_0000_0001;
      12'h320: m_countinhibit = v & 64'h1FD;
      12'h323, 12'h324, 12'h325, 12'h326, 12'h327, 12'h328: m_mhpmevent[a[3:0]] = v;
      12'h340: m_mscratch = v;
      12'h341: m_mepc = v & ~64'h1;
      12'h342: m_mcause = v;
      12'h343: m_mtval = v;
      12'h344: m_mip_soft = v & 64'h222;
      12'h3A0: begin
        for (int i = 0; i < 8; i++) begin
          if (!m_pmpcfg0[8*i+7]) m_pmpcfg0[8*i+:8] = pmp_legal(v[8*i+:8]);
        end
      end
      12'h3B0: begin
        if (!m_pmpcfg0[7] && !(m_pmpcfg0[15] && m_pmpcfg0[12:11] == 2'b01)) begin
          m_pmpaddr0 = v & ((64'd1 << 38) - 1);
        end
      end
      12'hB02: m_minstret = v;
      default: ;
    endcase
  endfunction

  function automatic bit is_counter(logic [11:0] a);
    return a == 12'hB00 || (a >= 12'hB03 && a <= 12'hB08);
  endfunction

  function automatic bit is_counter_setup(logic [11:0] a);
    return a == 12'h320 || (a >= 12'h323 && a <= 12'h328);
  endfunction

  // counter number of a machine counter or its read-only view, 0 for mcycle, else -1
  function automatic int counter_number(logic [11:0] a);
    if (a == 12'hB00 || a == 12'hC00) return 0;
    if ((a[11:4] == 8'hB0 || a[11:4] == 8'hC0) && a[3:0] >= 3 && a[3:0] <= 8) return int'(a[3:0]);
    return -1;
  endfunction

  // value the trace shows after a write: what a read then returns
  function automatic logic [63:0] csr_written_value(logic [11:0] a);
    if (a == 12'h7C0) return m_mbuserr_written;
    if (is_counter(a)) return m_counter_traced;
    return csr_value(a);
  endfunction

  // bus errors driven to the rob, kept from the last read of mbuserr on
  typedef struct {
    int          cycle;
    bit          dcache;
    logic [2:0]  dcache_kind;
    logic [39:0] dcache_addr;
    bit          l2;
    logic [2:0]  l2_kind;
    logic [39:0] l2_addr;
  } buserr_event_t;

  buserr_event_t buserr_events[$];

  // The register's rule: the first error while VALID is clear is recorded, the D-cache's ahead of
  // the L2's, and any other error sets OVERFLOW.
  function automatic logic [63:0] buserr_record(logic [63:0] value, buserr_event_t e);
    if (!e.dcache && !e.l2) return value;
    if (value[63] || (e.dcache && e.l2)) value[59] = 1'b1;
    if (!value[63]) begin
      value[63]    = 1'b1;
      value[62:60] = e.dcache ? e.dcache_kind : e.l2_kind;
      value[39:0]  = e.dcache ? e.dcache_addr : e.l2_addr;
    end
    return value;
  endfunction

  // A write of mbuserr clears VALID and stores KIND, OVERFLOW and ADDR. The errors that arrived from
  // the instruction's read up to the write's own cycle are kept whatever VALID was at the read: the
  // first sets VALID with its KIND and ADDR, and a second sets OVERFLOW.
  function automatic void mbuserr_write(logic [63:0] value, rob_op op, int write_cycle);
    logic [63:0] after = {1'b0, value[62:59], 19'b0, value[39:0]};
    int valid_at_read = int'(op.read_value[63]);
    int kept = 0;
    foreach (buserr_events[i]) begin
      buserr_event_t e = buserr_events[i];
      window_place_e place;
      if (e.cycle < op.read_cycle || e.cycle > write_cycle) continue;
      place = (e.cycle == op.read_cycle) ? AT_READ : (e.cycle == write_cycle) ? AT_WRITE : BETWEEN;
      if (e.dcache && e.l2) buserr_both[valid_at_read][place]++;
      for (int source = 0; source < 2; source++) begin
        if (source == 0 ? !e.dcache : !e.l2) continue;
        if (kept == 0) begin
          after[63]    = 1'b1;
          after[62:60] = (source == 0) ? e.dcache_kind : e.l2_kind;
          after[39:0]  = (source == 0) ? e.dcache_addr : e.l2_addr;
          buserr_first[valid_at_read][place]++;
        end else begin
          after[59] = 1'b1;
          if (kept == 1) buserr_second[valid_at_read][place]++;
        end
        kept++;
      end
    end
    m_mbuserr_written = after;

    // errors after the write, up to the cycle the commit shows
    foreach (buserr_events[i]) begin
      if (buserr_events[i].cycle > write_cycle) begin
        after = buserr_record(after, buserr_events[i]);
        if (buserr_events[i].cycle == write_cycle + 1) buserr_after_write++;
      end
    end
    m_mbuserr = after;
  endfunction

  // performance events driven to the rob in the last cycles, bit n for event n
  localparam int EventHistory = 16;
  // an event pulse is counted in the cycle after it is driven
  localparam int EventToCount = 1;
  logic [29:0] event_history         [EventHistory];
  int          event_odds = 3;
  int          events_quiet = 0;
  int          counter_pending       [           9];
  bit          counter_pending_window[           9];
  logic [11:0] counter_follow = '0;

  function automatic logic [63:0] counter_get(int n);
    return (n == 0) ? m_mcycle : m_mhpmcounter[n];
  endfunction

  function automatic void counter_set(int n, logic [63:0] value);
    if (n == 0) m_mcycle = value;
    else m_mhpmcounter[n] = value;
  endfunction

  // whether counter n counts in cycle c under the given inhibit bits and selector
  function automatic bit counts_in(int n, int c, logic [63:0] inhibit, logic [63:0] selector);
    int driven = c - EventToCount;
    if (inhibit[n]) return 1'b0;
    if (n == 0) return 1'b1;
    if (driven < 0 || selector < 2 || selector > 29) return 1'b0;
    return event_history[driven%EventHistory][selector];
  endfunction

  function automatic logic [63:0] selector_of(int n);
    return (n == 0) ? '0 : m_mhpmevent[n];
  endfunction

  // counts of cycle c, after the inputs of that cycle are driven
  function automatic void count_cycle(int c);
    counter_set(0, counter_get(0) + 64'(counts_in(0, c, m_countinhibit, '0)));
    for (int n = 3; n <= 8; n++) begin
      counter_set(n, counter_get(n) + 64'(counts_in(n, c, m_countinhibit, m_mhpmevent[n])));
    end
  endfunction

  // The model learns of a write two cycles after it took effect, so the cycles since are counted
  // again under the new inhibit bits and selectors.
  function automatic void counter_setup_write(logic [11:0] a, logic [63:0] value, int write_cycle);
    logic [63:0] old_inhibit = m_countinhibit;
    logic [63:0] old_selector[3:8] = m_mhpmevent;
    csr_write(a, value);
    for (int c = write_cycle + 1; c < cycle; c++) begin
      counter_set(0, counter_get(0) - 64'(counts_in(0, c, old_inhibit, '0)) + 64'(counts_in(
                  0, c, m_countinhibit, '0)));
      for (int n = 3; n <= 8; n++) begin
        counter_set(n, counter_get(n) - 64'(counts_in(n, c, old_inhibit, old_selector[n]
                    )) + 64'(counts_in(n, c, m_countinhibit, m_mhpmevent[n])));
      end
    end
  endfunction

  // A CSRRS or CSRRC of a counter adds the counts from its read up to its write's cycle, that cycle
  // included, to the value it writes. A CSRRW writes its value as it is.
  function automatic void counter_write(logic [63:0] value, rob_op op, int write_cycle);
    int n = counter_number(op.csr_addr);
    logic [63:0] late = '0;
    logic [63:0] window;
    counter_case_e form;
    for (int c = write_cycle + 1; c < cycle; c++) begin
      late += 64'(counts_in(n, c, m_countinhibit, selector_of(n)));
    end
    window = counter_get(n) - op.read_value - late;
    m_counter_written = (op.csr_op == 0) ? value : value + window;
    counter_set(n, m_counter_written + late);
    // The trace of the commit shows the counter in the cycle after the write: the value written,
    // before the counts of the window reach it with that cycle's own (doc/interface.rst, Retire monitor).
    m_counter_traced = value;

    if (m_countinhibit[n]) form = WRITE_INHIBITED;
    else if (op.csr_op == 0) form = WRITE_PLAIN;
    else if (op.csr_op == 1) form = (op.operand == 0) ? SET_NOTHING : SET_MASK;
    else form = (op.operand == 0) ? CLEAR_NOTHING : CLEAR_MASK;
    counter_pending[n] = int'(form);
    counter_pending_window[n] = (n != 0) && (op.csr_op != 0) && (window != 0);
  endfunction

  // trap entry and the target the flush must carry
  function automatic logic [63:0] model_trap(bit interrupt, logic [4:0] code, logic [63:0] tval,
                                             logic [63:0] epc);
    logic [63:0] delegation = interrupt ? m_mideleg : m_medeleg;
    bit to_s = (m_priv != PRIV_M) && delegation[code];
    logic [63:0] vector = to_s ? m_stvec : m_mtvec;
    logic [63:0] target = vector & ~64'h3;
    if (interrupt && vector[0]) target = target + 64'(code) * 4;
    if (to_s) begin
      m_sepc = epc;
      m_scause = {interrupt, 58'b0, code};
      m_stval = tval;
      m_mstatus[5] = m_mstatus[1];
      m_mstatus[8] = (m_priv == PRIV_S);
      m_mstatus[1] = 1'b0;
      m_priv = PRIV_S;
    end else begin
      m_mepc = epc;
      m_mcause = {interrupt, 58'b0, code};
      m_mtval = tval;
      m_mstatus[7] = m_mstatus[3];
      m_mstatus[12:11] = 2'(m_priv);
      m_mstatus[3] = 1'b0;
      m_priv = PRIV_M;
    end
    return target;
  endfunction

  // the interrupt the model would take now, or -1
  function automatic int model_interrupt();
    int order[7] = '{11, 3, 7, 9, 1, 5, 16};
    logic [63:0] pending = model_mip() & m_mie;
    bit m_on = (m_priv != PRIV_M) || m_mstatus[3];
    bit s_on = (m_priv == PRIV_U) || (m_priv == PRIV_S && m_mstatus[1]);
    logic [63:0] m_ints = m_on ? (pending & ~m_mideleg) : '0;
    logic [63:0] s_ints = s_on ? (pending & m_mideleg) : '0;
    logic [63:0] chosen = (m_ints != 0) ? m_ints : s_ints;
    foreach (order[i]) if (chosen[order[i]]) return order[i];
    return -1;
  endfunction

  // stimulus state
  rob_id_t        model_tail;
  rob_id_t        model_head;
  logic    [47:0] next_pc = 48'h8000_0000;
  bit             flush_expected = 1'b0;
  logic    [63:0] flush_expected_pc;
  int             irq_waiting = 0;
  int             wfi_waiting = 0;
  int             phase_calm = 0;
  int             phase_csr = 0;

  function automatic rob_id_t id_add(rob_id_t id, int n);
    int value = int'(id.idx) + n;
    rob_id_t result = id;
    if (value >= ROB_DEPTH) begin
      value -= ROB_DEPTH;
      result.wrap = ~id.wrap;
    end
    result.idx = ROB_IDX_W'(value);
    return result;
  endfunction

  function automatic vaddr_t to_vaddr(logic [63:0] value);
    vaddr_t result;
    result.addr = value[47:0];
    result.invalid = !((&value[63:47]) || !(|value[63:47]));
    return result;
  endfunction

  function automatic logic [63:0] sext48(logic [47:0] a);
    return {{16{a[47]}}, a};
  endfunction

  function automatic int pick_port(op_kind_e kind);
    case (kind)
      OP_LOAD, OP_LR: return 4;
      OP_STORE, OP_AMO: return 5;
      OP_FP: return ($urandom_range(2) == 0) ? 3 : 6 + $urandom_range(1);
      OP_BRANCH, OP_CSR, OP_SFENCE: return 2;
      default: return $urandom_range(3);
    endcase
  endfunction

  function automatic logic [63:0] counter_operand();
    case ($urandom_range(
        7
    ))
      0, 1, 2, 3: return '0;
      4: return 64'd1 << $urandom_range(63);
      5: return 64'($urandom_range(255));
      6: return ($urandom_range(1) == 0) ? '1 : ~64'($urandom_range(255));
      default: return {$urandom, $urandom};
    endcase
  endfunction

  // mostly events the testbench drives, now and then a value that counts nothing
  function automatic logic [63:0] event_selector();
    case ($urandom_range(
        9
    ))
      0: return '0;
      1: return {$urandom, $urandom} | 64'h100;
      2: return 64'h1_0000_0000 | 64'($urandom_range(2, 29));
      default: return 64'($urandom_range(2, 29));
    endcase
  endfunction

  function automatic rob_op new_op();
    rob_op op = new();
    int roll = $urandom_range(99);
    if (phase_calm > 0) roll = $urandom_range(59);
    if (phase_csr > 0 && $urandom_range(3) != 0) roll = 70;
    op.kind = (roll < 30) ? OP_PLAIN : (roll < 34) ? OP_ZERO : (roll < 44) ? OP_LOAD :
              (roll < 52) ? OP_STORE : (roll < 60) ? OP_FP : (roll < 68) ? OP_BRANCH :
              (roll < 70) ? OP_FAULT : (roll < 82) ? OP_CSR : (roll < 84) ? OP_ECALL :
              (roll < 85) ? OP_EBREAK : (roll < 88) ? OP_MRET : (roll < 89) ? OP_SRET :
              (roll < 90) ? OP_WFI : (roll < 92) ? OP_FENCE : (roll < 94) ? OP_FENCE_I :
              (roll < 96) ? OP_SFENCE : (roll < 98) ? OP_AMO : OP_LR;
    if (op.kind == OP_WFI && !m_mie[11]) op.kind = OP_FENCE;
    op.pc = next_pc;
    op.read_cycle = -1;
    op.write_cycle = -1;
    op.rvc = (op.kind == OP_PLAIN || op.kind == OP_LOAD) && ($urandom_range(3) == 0);
    op.insn = op.rvc ? 32'($urandom_range(16'hFFFF)) : $urandom;
    op.fused = (op.kind == OP_PLAIN) && ($urandom_range(5) == 0);
    op.rvc2 = op.fused && 1'($urandom_range(1));
    op.insn2 = op.fused ? $urandom : '0;
    op.rd_valid = 1'($urandom_range(1));
    op.rd_fp = (op.kind == OP_FP) && 1'($urandom_range(1));
    op.rd = 5'($urandom);
    op.pdst = 8'($urandom);
    op.old_pdst = 8'($urandom);
    op.record = (op.kind == OP_BRANCH) && 1'($urandom_range(1));
    op.two_parts = (op.kind == OP_STORE) || (op.kind == OP_AMO);
    op.at_head  = (op.kind == OP_CSR) || (op.kind == OP_SFENCE) || (op.kind == OP_AMO) ||
                  (op.kind == OP_LR);
    op.port = pick_port(op.kind);
    op.due_first = cycle + 2 + $urandom_range(phase_calm > 0 ? 200 : 30);
    op.due_second = cycle + 2 + $urandom_range(phase_calm > 0 ? 200 : 30);
    op.exc = 1'b0;
    if ((op.kind == OP_LOAD || op.kind == OP_STORE) && $urandom_range(11) == 0) begin
      op.exc   = 1'b1;
      op.cause = (op.kind == OP_LOAD) ? EXC_LOAD_PAGE : EXC_STORE_ACCESS;
      op.tval  = {$urandom, $urandom};
    end
    op.replay = (op.kind == OP_LOAD) && !op.exc && ($urandom_range(14) == 0);
    op.fflags = (op.kind == OP_FP) ? 5'($urandom) & 5'($urandom) : '0;
    op.mispredict = (op.kind == OP_BRANCH) && ($urandom_range(5) == 0);
    if (op.kind == OP_FAULT) begin
      op.cause = ($urandom_range(2) == 0) ?
          EXC_INSN_PAGE : ($urandom_range(1) == 0) ? EXC_INSN_ACCESS : EXC_ILLEGAL;
      op.fault_upper = (op.cause != EXC_ILLEGAL) && 1'($urandom_range(1));
    end
    if (op.kind == OP_CSR) begin
      logic [11:0] choices[22] = '{
          12'h344,
          12'h340,
          12'h140,
          12'h300,
          12'h304,
          12'h303,
          12'h302,
          12'h305,
          12'h105,
          12'h341,
          12'h141,
          12'h003,
          12'h001,
          12'hB02,
          12'hC02,
          12'h100,
          12'h144,
          12'h180,
          12'h3B0,
          12'h7FF,
          12'h7C0,
          12'hF14
      };
      logic [11:0] counters[25] = '{
          12'hB00,
          12'hB00,
          12'hB00,
          12'hB00,
          12'hB00,
          12'hB00,
          12'hB00,
          12'hB03,
          12'hB04,
          12'hB05,
          12'hB06,
          12'hB07,
          12'hB08,
          12'hC00,
          12'hC03,
          12'hC08,
          12'h320,
          12'h320,
          12'h323,
          12'h324,
          12'h325,
          12'h326,
          12'h327,
          12'h328,
          12'hB09
      };
      op.csr_addr = choices[$urandom_range(21)];
      if ($urandom_range(7) == 0) op.csr_addr = 12'h3A0;
      if ($urandom_range(2) == 0) op.csr_addr = 12'h7C0;
      else if ($urandom_range(2) == 0) op.csr_addr = counters[$urandom_range(24)];
      if (op.csr_addr == 12'h304) op.operand[11] = (op.csr_op != 2);
      op.csr_op     = $urandom_range(2);
      op.csr_writes = $urandom_range(3) != 0;
      op.operand    = {$urandom, $urandom};
      // mbuserr is cleared as a handler would clear it
      if (op.csr_addr == 12'h7C0 && $urandom_range(1) == 0) op.operand = (op.csr_op == 2) ? '1 : '0;
      if (op.csr_addr == 12'h7C0) op.csr_writes = $urandom_range(7) != 0;
      if (counter_number(op.csr_addr) >= 0) begin
        op.operand = counter_operand();
        op.csr_writes = $urandom_range(7) != 0;
      end
      if (op.csr_addr == 12'h320) begin
        case ($urandom_range(
            3
        ))
          0, 1: op.operand = '0;
          2: op.operand = 64'($urandom & $urandom) & 64'h1FD;
          default: op.operand = 64'($urandom & $urandom) & 64'h1FD | 64'h1;
        endcase
      end
      // selectors are written whole, so none lands on an event that the testbench does not drive
      if (op.csr_addr >= 12'h323 && op.csr_addr <= 12'h328) begin
        op.csr_op  = 0;
        op.operand = event_selector();
      end
      // writes that open interrupts now and then
      if ($urandom_range(3) == 0) begin
        op.csr_addr = $urandom_range(1) ? 12'h300 : 12'h304;
        op.csr_op = 0;
        op.csr_writes = 1'b1;
        op.operand = (op.csr_addr == 12'h300) ? 64'h0000_0000_0000_1888 : 64'h0000_0000_0000_0AAA;
      end
      // illegal accesses return to M-mode while the CSR cases run
      if (phase_csr > 0 && op.csr_addr == 12'h302) op.operand[2] = 1'b0;
      // a counter just written is read back, or written again
      if (counter_follow != 0 && $urandom_range(3) != 0) begin
        op.csr_addr = counter_follow;
        op.csr_op = $urandom_range(2);
        op.csr_writes = $urandom_range(4) == 0;
        op.operand = counter_operand();
        if (!op.csr_writes && $urandom_range(1) == 0) op.csr_addr[11:8] = 4'hC;
        counter_follow = '0;
      end
      op.insn = {op.csr_addr, 5'($urandom_range(1, 31)), 3'(op.csr_op + 1), 5'(op.rd), 7'h73};
    end
    if (op.kind == OP_SFENCE) op.insn = {7'h09, 5'd0, 5'($urandom), 3'd0, 5'd0, 7'h73};
    if (op.kind == OP_SFENCE) op.operand = {16'b0, $urandom, 16'($urandom)};
    next_pc = next_pc + (op.rvc ? 48'd2 : 48'd4) + (op.fused ? (op.rvc2 ? 48'd2 : 48'd4) : 48'd0);
    return op;
  endfunction

  function automatic op_fields_t fields_of(rob_op op);
    op_fields_t f = '0;
    f.rvc  = op.rvc;
    f.rvc2 = op.rvc2;
    f.fuse = op.fused ? FUSE_LUI_ADDI : FUSE_NONE;
    case (op.kind)
      OP_PLAIN:  f.fu = FU_ALU;
      OP_ZERO: begin
        f.fu = FU_ALU;
        f.zero_idiom = 1'b1;
      end
      OP_LOAD:   f.fu = FU_LOAD;
      OP_STORE:  f.fu = FU_STORE;
      OP_FP:     f.fu = (op.port == 3) ? FU_I2F : FU_FADD;
      OP_BRANCH: f.fu = FU_BRANCH;
      OP_FAULT:  f.fu = FU_NONE;
      OP_CSR: begin
        f.fu = FU_CSR;
        f.serialize = 1'b1;
        f.csr_addr = op.csr_addr;
      end
      OP_AMO: begin
        f.fu = FU_AMO;
        f.op = op_t'(AMO_ADD);
        f.serialize = 1'b1;
      end
      OP_LR: begin
        f.fu = FU_AMO;
        f.op = op_t'(AMO_LR);
        f.serialize = 1'b1;
      end
      default: begin
        f.fu = FU_SYSTEM;
        f.serialize = 1'b1;
        case (op.kind)
          OP_ECALL:   f.op = op_t'(SYS_ECALL);
          OP_EBREAK:  f.op = op_t'(SYS_EBREAK);
          OP_MRET:    f.op = op_t'(SYS_MRET);
          OP_SRET:    f.op = op_t'(SYS_SRET);
          OP_WFI:     f.op = op_t'(SYS_WFI);
          OP_FENCE:   f.op = op_t'(SYS_FENCE);
          OP_FENCE_I: f.op = op_t'(SYS_FENCE_I);
          default:    f.op = op_t'(SYS_SFENCE_VMA);
        endcase
      end
    endcase
    return f;
  endfunction

  function automatic bit complete_at_dispatch(rob_op op);
    return !(op.kind inside {OP_PLAIN, OP_LOAD, OP_STORE, OP_FP, OP_BRANCH, OP_CSR, OP_SFENCE,
                             OP_AMO, OP_LR});
  endfunction

  function automatic bit op_done(rob_op op);
    if (complete_at_dispatch(op)) return 1'b1;
    return op.sent_first && (!op.two_parts || op.sent_second);
  endfunction

  function automatic logic [47:0] op_next_pc(rob_op op);
    return op.pc + (op.rvc ? 48'd2 : 48'd4) + (op.fused ? (op.rvc2 ? 48'd2 : 48'd4) : 48'd0);
  endfunction

  function automatic bit head_illegal(rob_op op);
    case (op.kind)
      OP_MRET:   return m_priv != PRIV_M;
      OP_SRET:   return m_priv == PRIV_U || (m_priv == PRIV_S && m_mstatus[22]);
      OP_WFI:    return m_priv == PRIV_U || (m_priv == PRIV_S && m_mstatus[21]);
      OP_SFENCE: return m_priv == PRIV_U || (m_priv == PRIV_S && m_mstatus[20]);
      default:   return 1'b0;
    endcase
  endfunction

  function automatic int find_op(rob_id_t id);
    foreach (program_order[i]) if (program_order[i].id == id) return i;
    return -1;
  endfunction

  // csr micro-op at the head, played as alu-br does it
  int           csr_stage = 0;
  rob_op        csr_op_now;
  int           csr_wait = 0;
  logic  [63:0] csr_read_value;
  bit           csr_read_illegal;

  // responders
  int           clean_delay = 0;
  int           invalidate_delay = 0;
  int           sfence_delay = 0;
  int           side_effect_cycles = 0;

  // observation of the outputs of this cycle
  task automatic observe();
    // commits in slot order
    for (int k = 0; k < COMMIT_WIDTH; k++) begin
      if (commit.valid[k]) begin
        rob_op op;
        if (program_order.size() == 0) begin
          fail("commit with nothing in flight");
          continue;
        end
        op = program_order.pop_front();
        commits++;
        if (flush_expected) fail("commit after a trap or a flushing commit");
        if (!op_done(op)) fail($sformatf("rob %0d committed before it completed", op.id.idx));
        if (op.exc || op.kind == OP_FAULT)
          fail($sformatf("excepting rob %0d committed", op.id.idx));
        if (op.replay && op.replay_sent) fail($sformatf("replayed rob %0d committed", op.id.idx));
        if (op.kind inside {OP_ECALL, OP_EBREAK}) fail("ecall or ebreak committed");
        if (head_illegal(op)) fail($sformatf("rob %0d committed in mode %0d", op.id.idx, m_priv));
        if (k > 0 && op.kind inside {OP_CSR, OP_MRET, OP_SRET, OP_WFI, OP_FENCE, OP_FENCE_I,
                                     OP_SFENCE, OP_AMO, OP_LR, OP_ECALL, OP_EBREAK}) begin
          fail("head-only macro-op committed outside slot 0");
        end
        if (commit.rd_valid[k] != op.rd_valid || commit.rd[k] != op.rd ||
            commit.pdst[k] != op.pdst || commit.old_pdst[k] != op.old_pdst ||
            commit.rd_fp[k] != op.rd_fp || commit.record[k] != op.record ||
            commit.load[k] != (op.kind inside {OP_LOAD, OP_LR}) ||
            commit.store[k] != (op.kind inside {OP_STORE, OP_AMO})) begin
          fail($sformatf("commit slot %0d fields differ for rob %0d", k, op.id.idx));
        end
        if (trace.pc[k] != sext48(
                op.pc
            ) || trace.insn[k] != op.insn || trace.fused[k] != op.fused ||
                (op.fused && trace.insn2[k] != op.insn2) || trace.pdst[k] != op.pdst ||
                trace.rd_valid[k] != op.rd_valid) begin
          fail($sformatf("trace slot %0d differs for rob %0d", k, op.id.idx));
        end
        model_head = id_add(op.id, 1);

        // architectural effects
        if (op.rd_fp || op.fflags != 0) m_mstatus[14:13] = 2'b11;
        m_fflags = m_fflags | 64'(op.fflags);
        if (op.kind == OP_WFI && (model_mip() & m_mie) == 0 && cycle - lines_changed > 8) begin
          fail("wfi retired with no interrupt pending");
        end
        if (op.kind == OP_CSR) begin
          if (trace.csr_valid[k] != op.csr_writes) fail("csr write not traced");
          if (op.csr_writes) begin
            logic [63:0] old = csr_value(op.csr_addr);
            logic [63:0] value;
            // only the software SEIP bit takes part in a set or clear of mip
            if (op.csr_addr == 12'h344) old[9] = m_mip_soft[9];
            if (op.csr_addr == 12'h7C0 || is_counter(op.csr_addr)) old = op.read_value;
            value = (op.csr_op == 0) ? op.operand :
                    (op.csr_op == 1) ? (old | op.operand) : (old & ~op.operand);
            if (op.write_cycle >= 0 && cycle - CsrWriteToCommit != op.write_cycle) begin
              fail($sformatf(
                   "csr %h write of rob %0d took effect in cycle %0d, model %0d",
                   op.csr_addr,
                   op.id.idx,
                   cycle - CsrWriteToCommit,
                   op.write_cycle
                   ));
            end
            if (op.csr_addr == 12'h7C0) mbuserr_write(value, op, cycle - CsrWriteToCommit);
            else if (is_counter(op.csr_addr)) counter_write(value, op, cycle - CsrWriteToCommit);
            else if (is_counter_setup(op.csr_addr))
              counter_setup_write(op.csr_addr, value, cycle - CsrWriteToCommit);
            else csr_write(op.csr_addr, value);
            if (is_counter(op.csr_addr)) counter_follow = op.csr_addr;
            if (is_counter_setup(op.csr_addr)) events_quiet = 4;
            if (trace.csr_addr[k] != op.csr_addr || (trace.csr_value[k] != csr_written_value(
                    op.csr_addr
                ) && !(op.csr_addr inside {12'h344, 12'h144} && cycle - lines_changed < 8))) begin
              fail($sformatf(
                   "csr %h trace value %h, model %h",
                   op.csr_addr,
                   trace.csr_value[k],
                   csr_written_value(
                       op.csr_addr
                   )
                   ));
            end
            flush_expected    = 1'b1;
            flush_expected_pc = sext48(op_next_pc(op));
          end
        end else if (trace.csr_valid[k]) begin
          fail("csr write traced for a macro-op without one");
        end
        // after the csr write, so that a write of mcountinhibit is counted under its new bits
        if (!m_countinhibit[2] && !(op.kind == OP_CSR && op.csr_writes && op.csr_addr == 12'hB02 &&
                                    trace.csr_valid[k])) begin
          m_minstret = m_minstret + (op.fused ? 2 : 1);
        end
        if (op.kind == OP_MRET) begin
          logic [1:0] mpp = m_mstatus[12:11];
          m_mstatus[3] = m_mstatus[7];
          m_mstatus[7] = 1'b1;
          m_mstatus[12:11] = 2'b00;
          if (mpp != 2'b11) m_mstatus[17] = 1'b0;
          m_priv = priv_e'(mpp);
          flush_expected = 1'b1;
          flush_expected_pc = m_mepc;
        end
        if (op.kind == OP_SRET) begin
          m_mstatus[1] = m_mstatus[5];
          m_mstatus[5] = 1'b1;
          m_priv = m_mstatus[8] ? PRIV_S : PRIV_U;
          m_mstatus[8] = 1'b0;
          m_mstatus[17] = 1'b0;
          flush_expected = 1'b1;
          flush_expected_pc = m_sepc;
        end
        if (op.kind inside {OP_FENCE_I, OP_SFENCE}) begin
          flush_expected    = 1'b1;
          flush_expected_pc = sext48(op_next_pc(op));
        end
      end
    end

    // traps
    if (trace.trap_valid) begin
      traps++;
      if (program_order.size() == 0) begin
        fail("trap with nothing in flight");
      end else begin
        rob_op op = program_order[0];
        logic [63:0] epc = sext48(op.pc);
        logic [4:0] code;
        logic [63:0] tval;
        bit interrupt = trace.trap_interrupt;
        if (trace.trap_epc != epc)
          fail($sformatf("trap epc %h, oldest pc %h", trace.trap_epc, epc));
        if (interrupt) begin
          int expected = model_interrupt();
          interrupts++;
          code = trace.trap_cause[4:0];
          tval = '0;
          if (cycle - lines_changed > 8 && expected != int'(code)) begin
            fail($sformatf("interrupt %0d taken, model expects %0d", code, expected));
          end
        end else begin
          case (op.kind)
            OP_FAULT: begin
              code = op.cause;
              tval = (op.cause == EXC_ILLEGAL) ? 64'(op.insn) : epc + (op.fault_upper ? 2 : 0);
            end
            OP_ECALL: begin
              code = 5'(8 + int'(m_priv));
              tval = '0;
            end
            OP_EBREAK: begin
              code = EXC_BREAKPOINT;
              tval = epc;
            end
            OP_MRET, OP_SRET, OP_WFI, OP_SFENCE, OP_CSR: begin
              code = EXC_ILLEGAL;
              tval = 64'(op.insn);
              if (op.kind == OP_CSR ? !op.exc : !head_illegal(op)) begin
                fail($sformatf("illegal-instruction trap at rob %0d in mode %0d", op.id.idx, m_priv
                     ));
              end
            end
            default: begin
              code = op.cause;
              tval = op.tval;
              if (!op.exc) fail($sformatf("trap at rob %0d which reported none", op.id.idx));
            end
          endcase
          if (trace.trap_cause != {1'b0, 58'b0, code} || trace.trap_tval != tval) begin
            fail($sformatf(
                 "trap cause %h tval %h, model %h %h", trace.trap_cause, trace.trap_tval, code, tval
                 ));
          end
        end
        flush_expected    = 1'b1;
        flush_expected_pc = model_trap(interrupt, code, tval, epc);
      end
    end

    // flush
    if (flush.valid) begin
      flushes++;
      if (!flush_expected) begin
        // only a load marked for replay flushes without a trap or a commit
        if (program_order.size() == 0 || !(program_order[0].replay && program_order[0].replay_sent))
        begin
          fail("unexpected flush");
        end else begin
          replays++;
          flush_expected_pc = sext48(program_order[0].pc);
        end
      end
      if (flush.pc != to_vaddr(flush_expected_pc)) begin
        fail($sformatf("flush pc %h, model %h", flush.pc, flush_expected_pc));
      end
      program_order.delete();
      model_tail = model_head;
      flush_expected = 1'b0;
      next_pc = flush.pc.addr;
      csr_stage = 0;
    end

    if (rob_alloc.free == 0) full_cycles++;

    // allocation ids and window size
    if (!flush_expected && !flush.valid && rob_alloc.next_id[0] != model_tail &&
        !(program_order.size() > 0 && program_order[0].replay && program_order[0].replay_sent)) begin
      fail($sformatf("next id %0d, model %0d", rob_alloc.next_id[0].idx, model_tail.idx));
    end

    // interrupts must not wait forever
    if (model_interrupt() >= 0 && cycle - lines_changed > 8) irq_waiting++;
    else irq_waiting = 0;
    if (irq_waiting > IrqPatience) begin
      fail("enabled interrupt pending but never taken");
      irq_waiting = 0;
    end
  endtask

  // Bus errors for an mbuserr access: one before the read to set VALID, then in the read cycle, in
  // the cycles between, in the write's own cycle and in the cycle after it. Bit 0 is the D-cache's
  // error and bit 1 the L2's.
  function automatic logic [1:0] error_sources(int percent);
    if ($urandom_range(99) >= percent) return '0;
    return ($urandom_range(2) == 0) ? 2'b11 : 2'($urandom_range(1, 2));
  endfunction

  function automatic void plan_bus_errors(rob_op op);
    // a quiet access leaves VALID clear for the next one
    if ($urandom_range(99) < 40) begin
      op.buserr_before = '0;
      op.buserr_at_read = '0;
      op.buserr_between_odds = 0;
      op.buserr_at_write = '0;
      op.buserr_after = '0;
      return;
    end
    op.buserr_before = error_sources(m_mbuserr[63] ? 20 : 15);
    op.buserr_at_read = error_sources(40);
    op.buserr_between_odds = ($urandom_range(2) == 0) ? 0 : $urandom_range(1, 4);
    op.buserr_at_write = error_sources(40);
    op.buserr_after = error_sources(30);
  endfunction

  // inputs for the next edge
  task automatic drive();
    rob_op     done_by_port    [8];
    bit        port_busy       [8];
    int        first_busy = -1;
    uop_part_e part_by_port    [8];
    bit        replay_by_port  [8];

    rob_alloc.valid = '0;
    rob_alloc.complete = '0;
    branch.valid = 1'b0;
    branch.mispredict = 1'b0;
    csr_access.read_valid = 1'b0;
    csr_access.write_valid = 1'b0;
    fence.dcache_clean_done = 1'b0;
    fence.icache_invalidate_done = 1'b0;
    fence.sfence_done = 1'b0;
    foreach (port_busy[p]) port_busy[p] = 1'b0;

    // completions, one per port, in random order of due entries
    foreach (program_order[i]) begin
      rob_op op = program_order[i];
      bit head_ok = commit.head_valid && commit.head == op.id;
      bit older_busy = (first_busy >= 0) && (i > first_busy);
      if (first_busy < 0 && !op_done(op)) first_busy = i;
      if (complete_at_dispatch(op) || op.kind == OP_CSR || op.kind == OP_SFENCE) continue;
      if (op.at_head && !head_ok) continue;
      if (!op.sent_first && cycle >= op.due_first && !port_busy[op.port] && $urandom_range(
              3
          ) != 0) begin
        port_busy[op.port] = 1'b1;
        done_by_port[op.port] = op;
        part_by_port[op.port] = op.two_parts ? UOP_STA : UOP_MAIN;
        replay_by_port[op.port] = 1'b0;
        op.sent_first = 1'b1;
      end else if (op.two_parts && !op.sent_second && cycle >= op.due_second &&
                   !port_busy[5] && $urandom_range(
              3
          ) != 0) begin
        port_busy[5] = 1'b1;
        done_by_port[5] = op;
        part_by_port[5] = UOP_STD;
        replay_by_port[5] = 1'b0;
        op.sent_second = 1'b1;
      end else if (op.replay && op.sent_first && !op.replay_sent && !port_busy[5] && older_busy &&
                   $urandom_range(
              7
          ) == 0) begin
        // a store address finds this load after it completed
        port_busy[5] = 1'b1;
        done_by_port[5] = op;
        part_by_port[5] = UOP_MAIN;
        replay_by_port[5] = 1'b1;
        op.replay_sent = 1'b1;
      end
    end

    // csr and sfence micro-ops at the head
    case (csr_stage)
      0: begin
        if (program_order.size() > 0 && commit.head_valid &&
            commit.head == program_order[0].id &&
            program_order[0].kind inside {OP_CSR, OP_SFENCE} && !program_order[0].head_started) begin
          csr_op_now = program_order[0];
          csr_op_now.head_started = 1'b1;
          csr_wait = 2 + $urandom_range(3);
          csr_stage = 1;
          if (csr_op_now.kind == OP_CSR && csr_op_now.csr_addr == 12'h7C0)
            plan_bus_errors(csr_op_now);
        end
      end
      1: begin
        csr_wait--;
        if (flush_expected) begin
          csr_stage = 0;
        end else if (csr_wait == 0) begin
          if (csr_op_now.kind == OP_SFENCE) begin
            csr_stage = 3;
          end else begin
            csr_access.read_valid = 1'b1;
            csr_access.read_addr = csr_op_now.csr_addr;
            csr_access.read_write_intent = csr_op_now.csr_writes;
            // the read returns the state before this cycle's bus errors
            csr_op_now.read_value = csr_value(csr_op_now.csr_addr);
            csr_op_now.read_cycle = cycle;
            if (csr_op_now.csr_addr == 12'h7C0) buserr_events.delete();
            csr_stage = 2;
          end
        end
      end
      2: begin
        bit allowed = csr_allowed(csr_op_now.csr_addr, csr_op_now.csr_writes);
        csr_reads++;
        if (flush_expected) begin
          // the micro-op belongs to a flushed macro-op, so its answer is not checked
          csr_reads--;
        end else if (csr_access.read_illegal != !allowed) begin
          fail($sformatf(
               "csr %h illegal %0d, model %0d in mode %0d",
               csr_op_now.csr_addr,
               csr_access.read_illegal,
               !allowed,
               m_priv
               ));
        end else if (allowed && csr_access.read_data != csr_op_now.read_value &&
                     !(csr_op_now.csr_addr inside {12'h344, 12'h144} && cycle - lines_changed < 8))
        begin
          fail($sformatf(
               "csr %h read %h, model %h",
               csr_op_now.csr_addr,
               csr_access.read_data,
               csr_op_now.read_value
               ));
        end else if (allowed && cycle - lines_changed >= 8 && csr_access.read_seip_external !=
                     (csr_op_now.csr_addr == 12'h344 && seip && !m_mip_soft[9])) begin
          fail($sformatf(
               "csr %h seip line alone %0d, model %0d",
               csr_op_now.csr_addr,
               csr_access.read_seip_external,
               csr_op_now.csr_addr == 12'h344 && seip && !m_mip_soft[9]
               ));
        end
        if (!flush_expected && allowed && csr_access.read_data == csr_op_now.read_value) begin
          int n = counter_number(csr_op_now.csr_addr);
          if (n >= 0 && counter_pending[n] >= 0) begin
            counter_checked[n!=0][counter_pending[n]]++;
            if (counter_pending_window[n]) counter_window_events++;
            counter_pending[n] = -1;
          end
        end
        csr_read_illegal = !allowed;
        // a set or clear of mip starts from the software SEIP bit, as the pipe does
        csr_read_value = csr_access.read_data;
        csr_read_value[9] = csr_read_value[9] && !csr_access.read_seip_external;
        csr_stage = 3;
      end
      3: begin
        if (!port_busy[2]) begin
          port_busy[2] = 1'b1;
          done_by_port[2] = csr_op_now;
          part_by_port[2] = UOP_MAIN;
          replay_by_port[2] = 1'b0;
          csr_op_now.sent_first = 1'b1;
          if (csr_op_now.kind == OP_CSR && csr_read_illegal) begin
            csr_op_now.exc   = 1'b1;
            csr_op_now.cause = EXC_ILLEGAL;
            csr_op_now.tval  = '0;
          end else if (csr_op_now.kind == OP_SFENCE || csr_op_now.csr_writes) begin
            csr_op_now.write_cycle = cycle + CompletionToWrite;
            csr_access.write_valid = 1'b1;
            csr_access.write_rob = csr_op_now.id;
            csr_access.write_data = (csr_op_now.kind == OP_SFENCE || csr_op_now.csr_op == 0) ?
                csr_op_now.operand : (csr_op_now.csr_op == 1) ?
                (csr_read_value | csr_op_now.operand) : (csr_read_value & ~csr_op_now.operand);
          end
          csr_stage = 0;
        end
      end
      default: csr_stage = 0;
    endcase

    // bus errors, planned around an mbuserr access at the head and rare elsewhere
    begin
      buserr_event_t e;
      logic [1:0] sources = 2'($urandom_range(2000) == 0) | 2'($urandom_range(2000) == 0) << 1;
      if (program_order.size() > 0 && program_order[0].kind == OP_CSR &&
          program_order[0].csr_addr == 12'h7C0 && program_order[0].head_started) begin
        rob_op op = program_order[0];
        if (op.read_cycle < 0) begin
          sources = op.buserr_before;
          op.buserr_before = '0;
        end else if (cycle == op.read_cycle) begin
          sources = op.buserr_at_read;
        end else if (op.write_cycle < 0 || cycle < op.write_cycle) begin
          sources = '0;
          if (op.buserr_between_odds > 0 && $urandom_range(op.buserr_between_odds) == 0)
            sources = 2'($urandom_range(1, 3));
        end else if (cycle == op.write_cycle) begin
          sources = op.buserr_at_write;
        end else if (cycle == op.write_cycle + 1) begin
          sources = op.buserr_after;
        end
      end
      e.cycle = cycle;
      e.dcache = sources[0];
      e.dcache_kind = 3'($urandom_range(1, 3));
      e.dcache_addr = {$urandom, $urandom};
      e.l2 = sources[1];
      e.l2_kind = 3'($urandom_range(1, 3));
      e.l2_addr = {$urandom, $urandom};
      dcache_buserr.valid = e.dcache;
      dcache_buserr.kind = e.dcache_kind;
      dcache_buserr.addr = e.dcache_addr;
      l2_buserr.valid = e.l2;
      l2_buserr.kind = e.l2_kind;
      l2_buserr.addr = e.l2_addr;
      if (e.dcache || e.l2) begin
        m_mbuserr = buserr_record(m_mbuserr, e);
        buserr_events.push_back(e);
      end
    end

    // Performance events are held off around a write of a selector or of mcountinhibit, because
    // which setting counts a pulse already on its way is left open.
    begin
      logic [29:0] bits = '0;
      bit setup_at_head = program_order.size() > 0 && program_order[0].kind == OP_CSR &&
          is_counter_setup(
          program_order[0].csr_addr
      ) && program_order[0].head_started;
      if (cycle % 1000 == 0) event_odds = $urandom_range(4);
      if (events_quiet > 0) events_quiet--;
      else if (!setup_at_head) begin
        for (int n = 2; n <= 29; n++) bits[n] = ($urandom_range(event_odds) == 0);
      end
      drive_events(bits);
      event_history[cycle%EventHistory] = bits;
    end

    // drive the completion ports
    begin
      logic [7:0] valid_bits = '0;
      complete_t payload[8];
      foreach (port_busy[p]) begin
        if (port_busy[p]) begin
          rob_op op = done_by_port[p];
          valid_bits[p] = 1'b1;
          payload[p].rob = op.id;
          payload[p].part = part_by_port[p];
          payload[p].exc.valid = op.exc && (part_by_port[p] != UOP_STD) && !replay_by_port[p];
          payload[p].exc.cause = exc_cause_e'(op.cause);
          payload[p].tval = op.tval;
          payload[p].fflags = op.fflags;
          payload[p].replay = replay_by_port[p];
        end else begin
          payload[p] = '0;
        end
      end
      drive_port(done_alu0, valid_bits[0], payload[0]);
      drive_port(done_alu1, valid_bits[1], payload[1]);
      drive_port(done_alubr, valid_bits[2], payload[2]);
      drive_port(done_muldiv, valid_bits[3], payload[3]);
      drive_port(done_ld, valid_bits[4], payload[4]);
      drive_port(done_st, valid_bits[5], payload[5]);
      drive_port(done_fp0, valid_bits[6], payload[6]);
      drive_port(done_fp1, valid_bits[7], payload[7]);

      // a mispredicting branch resolves with its completion
      if (valid_bits[2] && done_by_port[2].kind == OP_BRANCH && done_by_port[2].mispredict) begin
        int index = find_op(done_by_port[2].id);
        branch.valid = 1'b1;
        branch.mispredict = 1'b1;
        branch.rob = done_by_port[2].id;
        mispredicts++;
        if (index >= 0) begin
          while (program_order.size() > index + 1) void'(program_order.pop_back());
          model_tail = id_add(done_by_port[2].id, 1);
          next_pc = 48'($urandom) & ~48'h1;
        end
      end
    end

    // allocation of up to four macro-ops, held back while a flush is on its way
    if (!branch.valid && !flush_expected && !flush.valid &&
        !(program_order.size() > 0 && program_order[0].replay && program_order[0].replay_sent)) begin
      int room = ROB_DEPTH - program_order.size();
      int want = $urandom_range(4);
      if (want > room) want = room;
      if (want > int'(rob_alloc.free)) want = int'(rob_alloc.free);
      for (int j = 0; j < want; j++) begin
        rob_op op = new_op();
        renamed_op_t r = '0;
        op.id = model_tail;
        model_tail = id_add(model_tail, 1);
        r.m.pc.addr = op.pc;
        r.m.insn = op.insn;
        r.m.insn2 = op.insn2;
        r.m.f = fields_of(op);
        r.m.rd = op.rd;
        r.m.rd_valid = op.rd_valid;
        r.m.rd_fp = op.rd_fp;
        r.m.pred.brq_valid = op.record;
        r.m.fault.valid = (op.kind == OP_FAULT);
        r.m.fault.cause = exc_cause_e'(op.cause);
        r.m.fault.tval_upper = op.fault_upper;
        r.pdst = op.pdst;
        r.old_pdst = op.old_pdst;
        rob_alloc.valid[j] = 1'b1;
        rob_alloc.op[j] = r;
        rob_alloc.complete[j] = complete_at_dispatch(op);
        program_order.push_back(op);
      end
    end

    // fence responders
    fence.sq_empty = ($urandom_range(7) != 0);
    if (fence.dcache_clean_request) begin
      if (clean_delay == 0) clean_delay = 1 + $urandom_range(6);
      else if (--clean_delay == 0) fence.dcache_clean_done = 1'b1;
    end
    if (fence.icache_invalidate_request) begin
      if (invalidate_delay == 0) invalidate_delay = 1 + $urandom_range(6);
      else if (--invalidate_delay == 0) fence.icache_invalidate_done = 1'b1;
    end
    if (fence.sfence_request) begin
      if (program_order.size() > 0 && fence.sfence_vaddr != program_order[0].operand[47:0]) begin
        fail("sfence address differs from the micro-op's value");
      end
      if (sfence_delay == 0) sfence_delay = 1 + $urandom_range(6);
      else if (--sfence_delay == 0) fence.sfence_done = 1'b1;
    end
    if (side_effect_cycles > 0) side_effect_cycles--;
    else if ($urandom_range(199) == 0) side_effect_cycles = 1 + $urandom_range(10);
    fence.side_effect_pending = (side_effect_cycles > 0);

    // interrupt lines change rarely and stay put
    if ($urandom_range(299) == 0) begin
      {seip, meip, mtip, msip} = 4'($urandom);
      lines_changed = cycle;
    end
    if (wfi_waiting > 60 && (line_bits & m_mie) == 0) begin
      msip = 1'b1;
      meip = 1'b1;
      lines_changed = cycle;
    end
    if (program_order.size() > 0 && program_order[0].kind == OP_WFI) wfi_waiting++;
    else wfi_waiting = 0;

    mtime = mtime + 1;
  endtask

  task automatic drive_events(logic [29:0] bits);
    events.icache_miss     = bits[2];
    events.itlb_miss       = bits[3];
    events.dcache_miss     = bits[4];
    events.dtlb_miss       = bits[5];
    events.l2_miss         = bits[6];
    events.load_replay     = bits[7];
    events.dispatch_stall  = bits[8];
    events.fetch_stall     = bits[9];
    events.indirect_hit    = bits[10];
    events.indirect_jump   = bits[11];
    events.return_hit      = bits[12];
    events.return_jump     = bits[13];
    events.filter_gated    = bits[14];
    events.order_violation = bits[15];
    events.store_set_wait  = bits[16];
    events.store_data_wait = bits[17];
    events.l2tlb_miss      = bits[18];
    events.walk            = bits[19];
    events.walk_cache_hit  = bits[20];
    events.prefetch_near   = bits[21];
    events.prefetch_far    = bits[22];
    events.prefetch_useful = bits[23];
    events.prefetch_late   = bits[24];
    events.redirect_stall  = bits[25];
    events.rob_full        = bits[26];
    events.lsq_full        = bits[27];
    events.ubtb_redirect   = bits[28];
    events.ubtb_override   = bits[29];
  endtask

  task automatic drive_port(virtual dgf_complete_if port, logic valid, complete_t payload);
    port.valid  = valid;
    port.rob    = payload.rob;
    port.part   = payload.part;
    port.exc    = payload.exc;
    port.tval   = payload.tval;
    port.fflags = payload.fflags;
    port.replay = payload.replay;
    port.taken  = 1'b0;
  endtask

  // Every case must be hit often enough, or the run proves nothing about it.
  localparam int MinimumCases = 20;

  task automatic require_cases(string name, int count);
    $display("tb_rob: %s: %0d", name, count);
    if (count < MinimumCases)
      fail($sformatf("%s hit %0d times, %0d needed", name, count, MinimumCases));
  endtask

  task automatic report_cases();
    string valid_names[2] = '{"VALID clear", "VALID set"};
    string place_names[3] = '{"in the read cycle", "between", "in the write cycle"};
    string form_names[CounterCases] = '{
        "csrrw",
        "csrrs of zero",
        "csrrs of a mask",
        "csrrc of zero",
        "csrrc of a mask",
        "write while inhibited"
    };
    string target_names[2] = '{"mcycle", "mhpmcounter"};
    foreach (buserr_first[v, p]) begin
      require_cases($sformatf("mbuserr, %s, first error %s", valid_names[v], place_names[p]),
                    buserr_first[v][p]);
      require_cases($sformatf("mbuserr, %s, second error %s", valid_names[v], place_names[p]),
                    buserr_second[v][p]);
      require_cases($sformatf("mbuserr, %s, both sources %s", valid_names[v], place_names[p]),
                    buserr_both[v][p]);
    end
    require_cases("mbuserr, error in the cycle after the write", buserr_after_write);
    foreach (counter_checked[t, f]) begin
      require_cases($sformatf("%s, %s, read back", target_names[t], form_names[f]),
                    counter_checked[t][f]);
    end
    require_cases("mhpmcounter, set or clear with events in the window", counter_window_events);
  endtask

  initial begin
    rob_alloc.valid = '0;
    rob_alloc.complete = '0;
    rob_alloc.lq = '0;
    rob_alloc.sq = '0;
    branch.valid = 1'b0;
    branch.mispredict = 1'b0;
    branch.tag = '0;
    branch.redirect_pc = '0;
    branch.lq = '0;
    branch.sq = '0;
    branch.record_valid = 1'b0;
    branch.record = '0;
    branch.taken = 1'b0;
    branch.target = '0;
    csr_access.read_valid = 1'b0;
    csr_access.write_valid = 1'b0;
    fence.sq_empty = 1'b1;
    fence.side_effect_pending = 1'b0;
    fence.dcache_clean_done = 1'b0;
    fence.icache_invalidate_done = 1'b0;
    fence.sfence_done = 1'b0;
    dcache_buserr.valid = 1'b0;
    dcache_buserr.kind = '0;
    dcache_buserr.addr = '0;
    l2_buserr.valid = 1'b0;
    l2_buserr.kind = '0;
    l2_buserr.addr = '0;
    events.slots = '0;
    drive_events('0);
    foreach (event_history[i]) event_history[i] = '0;
    foreach (counter_pending[n]) counter_pending[n] = -1;
    drive_port(done_alu0, 1'b0, '0);
    drive_port(done_alu1, 1'b0, '0);
    drive_port(done_alubr, 1'b0, '0);
    drive_port(done_muldiv, 1'b0, '0);
    drive_port(done_ld, 1'b0, '0);
    drive_port(done_st, 1'b0, '0);
    drive_port(done_fp0, 1'b0, '0);
    drive_port(done_fp1, 1'b0, '0);
    model_reset();
    model_tail = '0;
    model_head = '0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    // the first edge out of reset is already counted
    count_cycle(-1);
    for (cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 5000 == 0) begin
        phase_calm = (cycle / 5000) % 3 == 1;
        phase_csr  = (cycle / 5000) % 3 == 2;
      end
      observe();
      drive();
      count_cycle(cycle);
      @(negedge clk);
    end

    $display(
        "tb_rob: %0d commits, %0d traps (%0d interrupts), %0d flushes, %0d replays, %0d mispredicts, %0d csr reads, %0d cycles full",
        commits, traps, interrupts, flushes, replays, mispredicts, csr_reads, full_cycles);
    report_cases();
    if (commits < 1000 || traps < 50 || interrupts < 5 || mispredicts < 50 || csr_reads < 100 ||
        replays < 5 || full_cycles < 10) begin
      fail("too little traffic to trust the run");
    end
    if (errors == 0) $display("PASS tb_rob");
    else $fatal(1, "FAIL tb_rob: %0d errors", errors);
    $finish;
  end

endmodule
