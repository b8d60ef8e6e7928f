module dgf_rob_csr
  import dgf_pkg::*;
  import dgf_rob_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic [63:0] hart_id,
    input logic [63:0] mtime,

    // synchronized interrupt lines
    input logic msip,
    input logic mtip,
    input logic meip,
    input logic seip,

    // errors no instruction can take
    input logic         dcache_buserr_valid,
    input logic   [2:0] dcache_buserr_kind,
    input paddr_t       dcache_buserr_addr,
    input logic         l2_buserr_valid,
    input logic   [2:0] l2_buserr_kind,
    input paddr_t       l2_buserr_addr,

    // read for the csr micro-op, answered next cycle
    input  logic         read_valid,
    input  logic  [11:0] read_addr,
    input  logic         read_write_intent,
    output xlen_t        read_data,
    output logic         read_illegal,
    output logic         read_seip_external,

    // value after a write, for the trace
    input  logic  [11:0] trace_addr,
    output xlen_t        trace_value,

    input logic         write_valid,
    input logic  [11:0] write_addr,
    input xlen_t        write_data,

    input logic        trap_valid,
    input logic        trap_interrupt,
    input logic  [4:0] trap_code,
    input xlen_t       trap_tval,
    input xlen_t       trap_epc,

    input  logic  xret_valid,
    input  logic  xret_machine,
    output xlen_t redirect_target,

    input logic       commit_fs_dirty,
    input logic [4:0] commit_fflags,

    // counters
    input  xlen_t                   mcycle,
    input  xlen_t                   minstret,
    input  xlen_t      [NumHpm-1:0] hpm_counter,
    output logic       [       8:0] count_inhibit,
    output hpm_event_t [NumHpm-1:0] hpm_event,

    // head checks
    output priv_e priv,
    output logic  tsr,
    output logic  tw,
    output logic  tvm,

    output logic       irq_pending,
    output logic [4:0] irq_code,
    output logic       wfi_wake,

    dgf_csr_if.rob csr
);

  localparam logic [63:0] MisaValue = (64'd2 << 62) | 64'h0014_112D;
  localparam logic [15:0] MedelegWritable = 16'hB3FF;
  localparam logic [16:0] MidelegWritable = 17'h0_0222;
  localparam logic [16:0] MieWritable = 17'h1_0AAA;
  localparam logic [16:0] MipWritable = 17'h0_0222;
  localparam logic [8:0] InhibitWritable = 9'h1FD;
  localparam logic [63:0] SstatusVisible = 64'h8000_0003_000C_6122;
  localparam int MenvcfgAdueBit = 61;
  localparam int PmpAddrW = PADDR_W - 2;

  // state
  priv_e                              priv_q;
  logic                               status_sie;
  logic                               status_mie;
  logic                               status_spie;
  logic                               status_mpie;
  logic                               status_spp;
  logic   [        1:0]               status_mpp;
  logic   [        1:0]               status_fs;
  logic                               status_mprv;
  logic                               status_sum;
  logic                               status_mxr;
  logic                               status_tvm;
  logic                               status_tw;
  logic                               status_tsr;
  logic   [       15:0]               medeleg;
  logic   [       16:0]               mideleg;
  logic   [       16:0]               mie;
  logic   [       16:0]               mip_soft;
  xlen_t                              mtvec;
  xlen_t                              stvec;
  xlen_t                              mscratch;
  xlen_t                              sscratch;
  xlen_t                              mepc;
  xlen_t                              sepc;
  xlen_t                              mcause;
  xlen_t                              scause;
  xlen_t                              mtval;
  xlen_t                              stval;
  logic   [        3:0]               satp_mode;
  logic   [       15:0]               satp_asid;
  logic   [  PPN_W-1:0]               satp_ppn;
  logic   [       31:0]               mcounteren;
  logic   [       31:0]               scounteren;
  logic   [        8:0]               mcountinhibit;
  logic                               menvcfg_fiom;
  logic                               menvcfg_adue;
  logic                               senvcfg_fiom;
  logic   [NUM_PMP-1:0][         7:0] pmpcfg;
  logic   [NUM_PMP-1:0][PmpAddrW-1:0] pmpaddr;
  logic   [        4:0]               fflags;
  logic   [        2:0]               frm;
  xlen_t  [ NumHpm-1:0]               mhpmevent;
  logic   [ NumHpm-1:0]               mhpmevent_high;
  logic                               buserr_valid;
  logic   [        2:0]               buserr_kind;
  logic                               buserr_overflow;
  paddr_t                             buserr_addr;
  logic                               window_valid;
  logic   [        2:0]               window_kind;
  paddr_t                             window_addr;
  logic                               window_overflow;
  logic                               tlb_flush_q;

  // views
  xlen_t                              mstatus_value;
  logic   [       16:0]               mip_value;

  always_comb begin
    mstatus_value        = '0;
    mstatus_value[1]     = status_sie;
    mstatus_value[3]     = status_mie;
    mstatus_value[5]     = status_spie;
    mstatus_value[7]     = status_mpie;
    mstatus_value[8]     = status_spp;
    mstatus_value[12:11] = status_mpp;
    mstatus_value[14:13] = status_fs;
    mstatus_value[17]    = status_mprv;
    mstatus_value[18]    = status_sum;
    mstatus_value[19]    = status_mxr;
    mstatus_value[20]    = status_tvm;
    mstatus_value[21]    = status_tw;
    mstatus_value[22]    = status_tsr;
    mstatus_value[33:32] = 2'd2;
    mstatus_value[35:34] = 2'd2;
    mstatus_value[63]    = (status_fs == 2'b11);
  end

  always_comb begin
    mip_value                = mip_soft;
    mip_value[IRQ_M_SOFT]    = msip;
    mip_value[IRQ_M_TIMER]   = mtip;
    mip_value[IRQ_M_EXT]     = meip;
    mip_value[IRQ_S_EXT]     = mip_soft[IRQ_S_EXT] | seip;
    mip_value[IRQ_BUS_ERROR] = buserr_valid;
  end

  // pmpaddr as read: napot shows the grain's low bits set, off and tor show them clear
  function automatic xlen_t pmpaddr_read(logic [1:0] mode, logic [PmpAddrW-1:0] address);
    logic [PmpAddrW-1:0] shown;
    if (mode == 2'b11) shown = address | PmpAddrW'(9'h1FF);
    else shown = address & ~PmpAddrW'(10'h3FF);
    return XLEN'(shown);
  endfunction

  // lookup shared by the read port and the trace
  logic  [11:0] lookup_addr;
  xlen_t        lookup_value;
  logic         lookup_exists;

  assign lookup_addr = read_valid ? read_addr : trace_addr;

  always_comb begin
    lookup_value  = '0;
    lookup_exists = 1'b1;
    if (lookup_addr[11:5] == 7'b1100_000 || lookup_addr[11:5] == 7'b1011_000) begin
      // counters and their machine copies
      if (lookup_addr[4:0] == 5'd0) lookup_value = mcycle;
      else if (lookup_addr[4:0] == 5'd1) begin
        lookup_value  = mtime;
        lookup_exists = (lookup_addr[11:8] == 4'hC);
      end else if (lookup_addr[4:0] == 5'd2) lookup_value = minstret;
      else begin
        for (int i = 0; i < NumHpm; i++) begin
          if (lookup_addr[4:0] == 5'(HpmFirst + i)) lookup_value = hpm_counter[i];
        end
      end
    end else if (lookup_addr[11:5] == 7'b0011_001 && lookup_addr[4:0] >= 5'(HpmFirst)) begin
      for (int i = 0; i < NumHpm; i++) begin
        if (lookup_addr[4:0] == 5'(HpmFirst + i)) lookup_value = mhpmevent[i];
      end
    end else if (lookup_addr[11:4] == 8'h3B) begin
      lookup_value = pmpaddr_read(pmpcfg[lookup_addr[3:0]][4:3], pmpaddr[lookup_addr[3:0]]);
    end else begin
      unique case (lookup_addr)
        CSR_FFLAGS:        lookup_value = XLEN'(fflags);
        CSR_FRM:           lookup_value = XLEN'(frm);
        CSR_FCSR:          lookup_value = XLEN'({frm, fflags});
        CSR_SSTATUS:       lookup_value = mstatus_value & SstatusVisible;
        CSR_SIE:           lookup_value = XLEN'(mie & mideleg);
        CSR_STVEC:         lookup_value = stvec;
        CSR_SCOUNTEREN:    lookup_value = XLEN'(scounteren);
        CSR_SENVCFG:       lookup_value = XLEN'(senvcfg_fiom);
        CSR_SSCRATCH:      lookup_value = sscratch;
        CSR_SEPC:          lookup_value = sepc;
        CSR_SCAUSE:        lookup_value = scause;
        CSR_STVAL:         lookup_value = stval;
        CSR_SIP:           lookup_value = XLEN'(mip_value & mideleg);
        CSR_SATP:          lookup_value = {satp_mode, satp_asid, 16'b0, satp_ppn};
        CSR_MVENDORID:     lookup_value = '0;
        CSR_MARCHID:       lookup_value = '0;
        CSR_MIMPID:        lookup_value = '0;
        CSR_MHARTID:       lookup_value = hart_id;
        CSR_MCONFIGPTR:    lookup_value = '0;
        CSR_MSTATUS:       lookup_value = mstatus_value;
        CSR_MISA:          lookup_value = MisaValue;
        CSR_MEDELEG:       lookup_value = XLEN'(medeleg);
        CSR_MIDELEG:       lookup_value = XLEN'(mideleg);
        CSR_MIE:           lookup_value = XLEN'(mie);
        CSR_MTVEC:         lookup_value = mtvec;
        CSR_MCOUNTEREN:    lookup_value = XLEN'(mcounteren);
        CSR_MENVCFG: begin
          lookup_value                 = XLEN'(menvcfg_fiom);
          lookup_value[MenvcfgAdueBit] = menvcfg_adue;
        end
        CSR_MCOUNTINHIBIT: lookup_value = XLEN'(mcountinhibit);
        CSR_MSCRATCH:      lookup_value = mscratch;
        CSR_MEPC:          lookup_value = mepc;
        CSR_MCAUSE:        lookup_value = mcause;
        CSR_MTVAL:         lookup_value = mtval;
        CSR_MIP:           lookup_value = XLEN'(mip_value);
        CSR_PMPCFG0:       lookup_value = pmpcfg[7:0];
        CSR_PMPCFG2:       lookup_value = pmpcfg[15:8];
        CSR_MBUSERR: begin
          lookup_value                       = XLEN'(buserr_addr);
          lookup_value[MBUSERR_VALID_BIT]    = buserr_valid;
          lookup_value[MBUSERR_KIND_LSB+:3]  = buserr_kind;
          lookup_value[MBUSERR_OVERFLOW_BIT] = buserr_overflow;
        end
        default:           lookup_exists = 1'b0;
      endcase
    end
  end

  // the trace shows every csr as a read would return it
  assign trace_value = lookup_value;

  // access checks
  logic access_illegal;
  logic counter_access;
  logic fp_access;

  assign counter_access = (read_addr[11:5] == 7'b1100_000);
  assign fp_access = (read_addr == CSR_FFLAGS) || (read_addr == CSR_FRM) || (read_addr == CSR_FCSR);

  always_comb begin
    access_illegal = !lookup_exists;
    if (2'(priv_q) < read_addr[9:8]) access_illegal = 1'b1;
    if (read_write_intent && (read_addr[11:10] == 2'b11)) access_illegal = 1'b1;
    if ((read_addr == CSR_SATP) && (priv_q == PRIV_S) && status_tvm) access_illegal = 1'b1;
    if (fp_access && (status_fs == 2'b00)) access_illegal = 1'b1;
    if (counter_access) begin
      if ((priv_q != PRIV_M) && !mcounteren[read_addr[4:0]]) access_illegal = 1'b1;
      if ((priv_q == PRIV_U) && !scounteren[read_addr[4:0]]) access_illegal = 1'b1;
    end
  end

  // the answer, and whether mip bit 9 is the seip line alone
  always_ff @(posedge clk) begin
    read_data          <= lookup_value;
    read_illegal       <= access_illegal;
    read_seip_external <= (lookup_addr == CSR_MIP) && seip && !mip_soft[IRQ_S_EXT];
  end

  // trap and xret targets

  // an interrupt into a vectored base adds four times its cause. The block above bit 7 is
  // incremented from the register, beside the low sum and the delegation lookup, and the
  // carry out of the low sum picks it. Bit 1 of a vector is held at zero.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic xlen_t trap_entry(xlen_t vector, logic interrupt, logic [4:0] code);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [5:0] low;
    low = {1'b0, vector[6:2]} + {1'b0, code};
    if (!(interrupt && vector[0])) return {vector[XLEN-1:2], 2'b00};
    return {low[5] ? (vector[XLEN-1:7] + 1'b1) : vector[XLEN-1:7], low[4:0], 2'b00};
  endfunction

  logic  trap_delegated;
  logic  trap_to_s;
  xlen_t machine_entry;
  xlen_t supervisor_entry;

  assign machine_entry    = trap_entry(mtvec, trap_interrupt, trap_code);
  assign supervisor_entry = trap_entry(stvec, trap_interrupt, trap_code);

  always_comb begin
    logic [31:0] delegation;
    delegation      = trap_interrupt ? 32'(mideleg) : 32'(medeleg);
    trap_delegated  = delegation[trap_code];
    trap_to_s       = (priv_q != PRIV_M) && trap_delegated;
    redirect_target = trap_to_s ? supervisor_entry : machine_entry;
    if (!trap_valid) redirect_target = xret_machine ? mepc : sepc;
  end

  // pmp write rules
  function automatic logic [7:0] pmpcfg_legal(logic [7:0] value);
    logic [7:0] cfg;
    cfg = value & 8'h9F;
    // na4 is not selectable with a 4 KiB grain, and write without read is reserved
    if (cfg[4:3] == 2'b10) cfg[4:3] = 2'b11;
    if (!cfg[0]) cfg[1] = 1'b0;
    return cfg;
  endfunction

  logic [NUM_PMP-1:0] pmpaddr_locked;

  always_comb begin
    for (int i = 0; i < NUM_PMP; i++) begin
      pmpaddr_locked[i] = pmpcfg[i][7];
      if (i + 1 < NUM_PMP) begin
        if (pmpcfg[(i+1)%NUM_PMP][7] && (pmpcfg[(i+1)%NUM_PMP][4:3] == 2'b01)) begin
          pmpaddr_locked[i] = 1'b1;
        end
      end
    end
  end

  // bus errors as hardware records them
  logic         buserr_read;
  logic         buserr_any;
  logic         buserr_both;
  logic   [2:0] buserr_in_kind;
  paddr_t       buserr_in_addr;
  logic         buserr_capture;
  logic         buserr_collide;
  logic         buserr_kept;
  logic   [2:0] kept_kind;
  paddr_t       kept_addr;
  logic         overflow_kept;

  assign buserr_read    = read_valid && (read_addr == CSR_MBUSERR);
  assign buserr_any     = dcache_buserr_valid || l2_buserr_valid;
  assign buserr_both    = dcache_buserr_valid && l2_buserr_valid;
  assign buserr_in_kind = dcache_buserr_valid ? dcache_buserr_kind : l2_buserr_kind;
  assign buserr_in_addr = dcache_buserr_valid ? dcache_buserr_addr : l2_buserr_addr;
  assign buserr_capture = buserr_any && !buserr_valid;
  assign buserr_collide = buserr_any && (buserr_valid || buserr_both);

  // A csr instruction writes mbuserr four cycles after it reads it. The errors that arrive from
  // that read up to the write's own cycle come after the write: the first of them is the record
  // that the write leaves, and a second one sets its overflow.
  assign buserr_kept    = window_valid || buserr_any;
  assign kept_kind      = window_valid ? window_kind : buserr_in_kind;
  assign kept_addr      = window_valid ? window_addr : buserr_in_addr;
  assign overflow_kept  = window_overflow || (window_valid && buserr_any) || buserr_both;

  logic write_fp;
  logic write_tlb;

  assign write_fp  = write_valid && ((write_addr == CSR_FFLAGS) || (write_addr == CSR_FRM) ||
                                     (write_addr == CSR_FCSR));
  assign write_tlb = write_valid && ((write_addr == CSR_SATP) || (write_addr == CSR_MENVCFG) ||
                                     (write_addr == CSR_PMPCFG0) || (write_addr == CSR_PMPCFG2) ||
                                     (write_addr[11:4] == 8'h3B));

  // the first error since the read; its valid bit is reset
  always_ff @(posedge clk) begin
    if (buserr_any && (buserr_read || !window_valid)) begin
      window_kind <= buserr_in_kind;
      window_addr <= buserr_in_addr;
    end
  end

  // state updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      priv_q          <= PRIV_M;
      status_sie      <= 1'b0;
      status_mie      <= 1'b0;
      status_spie     <= 1'b0;
      status_mpie     <= 1'b0;
      status_spp      <= 1'b0;
      status_mpp      <= 2'b00;
      status_fs       <= 2'b00;
      status_mprv     <= 1'b0;
      status_sum      <= 1'b0;
      status_mxr      <= 1'b0;
      status_tvm      <= 1'b0;
      status_tw       <= 1'b0;
      status_tsr      <= 1'b0;
      medeleg         <= '0;
      mideleg         <= '0;
      mie             <= '0;
      mip_soft        <= '0;
      mtvec           <= '0;
      stvec           <= '0;
      mscratch        <= '0;
      sscratch        <= '0;
      mepc            <= '0;
      sepc            <= '0;
      mcause          <= '0;
      scause          <= '0;
      mtval           <= '0;
      stval           <= '0;
      satp_mode       <= '0;
      satp_asid       <= '0;
      satp_ppn        <= '0;
      mcounteren      <= '0;
      scounteren      <= '0;
      mcountinhibit   <= '0;
      menvcfg_fiom    <= 1'b0;
      menvcfg_adue    <= 1'b1;
      senvcfg_fiom    <= 1'b0;
      pmpcfg          <= '0;
      pmpaddr         <= '0;
      fflags          <= '0;
      frm             <= '0;
      mhpmevent       <= '0;
      mhpmevent_high  <= '0;
      buserr_valid    <= 1'b0;
      buserr_kind     <= '0;
      buserr_overflow <= 1'b0;
      buserr_addr     <= '0;
      window_valid    <= 1'b0;
      window_overflow <= 1'b0;
      tlb_flush_q     <= 1'b0;
    end else begin
      tlb_flush_q <= write_tlb;

      // retired fp work
      if (commit_fs_dirty) status_fs <= 2'b11;
      fflags <= fflags | commit_fflags;

      // hardware capture of bus errors, and the errors since the last read of mbuserr
      window_valid <= buserr_any || (window_valid && !buserr_read);
      window_overflow <= (buserr_any && window_valid && !buserr_read) || buserr_both ||
                         (window_overflow && !buserr_read);
      if (buserr_collide) buserr_overflow <= 1'b1;
      if (buserr_capture) begin
        buserr_valid <= 1'b1;
        buserr_kind  <= buserr_in_kind;
        buserr_addr  <= buserr_in_addr;
      end

      if (write_valid) begin
        if (write_fp) status_fs <= 2'b11;
        if (write_addr[11:4] == 8'h3B) begin
          if (!pmpaddr_locked[write_addr[3:0]]) begin
            pmpaddr[write_addr[3:0]] <= write_data[PmpAddrW-1:0];
          end
        end
        if ((write_addr[11:5] == 7'b0011_001) && (write_addr[4:0] >= 5'(HpmFirst)) &&
            (write_addr[4:0] <= 5'(HpmFirst + NumHpm - 1))) begin
          mhpmevent[3'(write_addr[4:0]-5'(HpmFirst))] <= write_data;
          mhpmevent_high[3'(write_addr[4:0]-5'(HpmFirst))] <= |write_data[XLEN-1:HpmEventW];
        end
        unique case (write_addr)
          CSR_FFLAGS:        fflags <= write_data[4:0];
          CSR_FRM:           frm <= write_data[2:0];
          CSR_FCSR: begin
            fflags <= write_data[4:0];
            frm    <= write_data[7:5];
          end
          CSR_SSTATUS: begin
            status_sie  <= write_data[1];
            status_spie <= write_data[5];
            status_spp  <= write_data[8];
            status_fs   <= write_data[14:13];
            status_sum  <= write_data[18];
            status_mxr  <= write_data[19];
          end
          CSR_SIE:           mie <= (mie & ~mideleg) | (write_data[16:0] & mideleg);
          CSR_STVEC:         stvec <= {write_data[XLEN-1:2], 1'b0, write_data[0]};
          CSR_SCOUNTEREN:    scounteren <= write_data[31:0];
          CSR_SENVCFG:       senvcfg_fiom <= write_data[0];
          CSR_SSCRATCH:      sscratch <= write_data;
          CSR_SEPC:          sepc <= {write_data[XLEN-1:1], 1'b0};
          CSR_SCAUSE:        scause <= write_data;
          CSR_STVAL:         stval <= write_data;
          CSR_SIP: begin
            mip_soft[IRQ_S_SOFT] <= mideleg[IRQ_S_SOFT] ? write_data[IRQ_S_SOFT]
                                                         : mip_soft[IRQ_S_SOFT];
          end
          CSR_SATP: begin
            // other modes leave satp unchanged
            if ((write_data[63:60] == 4'd0) || (write_data[63:60] == 4'd8) ||
                (write_data[63:60] == 4'd9)) begin
              satp_mode <= write_data[63:60];
              satp_asid <= write_data[59:44];
              satp_ppn  <= write_data[PPN_W-1:0];
            end
          end
          CSR_MSTATUS: begin
            status_sie  <= write_data[1];
            status_mie  <= write_data[3];
            status_spie <= write_data[5];
            status_mpie <= write_data[7];
            status_spp  <= write_data[8];
            // the reserved mode 2 reads back as user
            status_mpp  <= (write_data[12:11] == 2'b10) ? 2'b00 : write_data[12:11];
            status_fs   <= write_data[14:13];
            status_mprv <= write_data[17];
            status_sum  <= write_data[18];
            status_mxr  <= write_data[19];
            status_tvm  <= write_data[20];
            status_tw   <= write_data[21];
            status_tsr  <= write_data[22];
          end
          CSR_MEDELEG:       medeleg <= write_data[15:0] & MedelegWritable;
          CSR_MIDELEG:       mideleg <= write_data[16:0] & MidelegWritable;
          CSR_MIE:           mie <= write_data[16:0] & MieWritable;
          CSR_MTVEC:         mtvec <= {write_data[XLEN-1:2], 1'b0, write_data[0]};
          CSR_MCOUNTEREN:    mcounteren <= write_data[31:0];
          CSR_MENVCFG: begin
            menvcfg_fiom <= write_data[0];
            menvcfg_adue <= write_data[MenvcfgAdueBit];
          end
          CSR_MCOUNTINHIBIT: mcountinhibit <= write_data[8:0] & InhibitWritable;
          CSR_MSCRATCH:      mscratch <= write_data;
          CSR_MEPC:          mepc <= {write_data[XLEN-1:1], 1'b0};
          CSR_MCAUSE:        mcause <= write_data;
          CSR_MTVAL:         mtval <= write_data;
          CSR_MIP:           mip_soft <= write_data[16:0] & MipWritable;
          CSR_PMPCFG0, CSR_PMPCFG2: begin
            for (int i = 0; i < 8; i++) begin
              if (!pmpcfg[(write_addr[1]?8 : 0)+i][7]) begin
                pmpcfg[(write_addr[1]?8 : 0)+i] <= pmpcfg_legal(write_data[8*i+:8]);
              end
            end
          end
          CSR_MBUSERR: begin
            buserr_valid    <= buserr_kept;
            buserr_overflow <= write_data[MBUSERR_OVERFLOW_BIT] || overflow_kept;
            buserr_kind     <= buserr_kept ? kept_kind : write_data[MBUSERR_KIND_LSB+:3];
            buserr_addr     <= buserr_kept ? kept_addr : write_data[PADDR_W-1:0];
          end
          default:           ;
        endcase
      end

      if (trap_valid) begin
        if (trap_to_s) begin
          sepc        <= trap_epc;
          scause      <= {trap_interrupt, 58'b0, trap_code};
          stval       <= trap_tval;
          status_spie <= status_sie;
          status_spp  <= (priv_q == PRIV_S);
          status_sie  <= 1'b0;
          priv_q      <= PRIV_S;
        end else begin
          mepc        <= trap_epc;
          mcause      <= {trap_interrupt, 58'b0, trap_code};
          mtval       <= trap_tval;
          status_mpie <= status_mie;
          status_mpp  <= 2'(priv_q);
          status_mie  <= 1'b0;
          priv_q      <= PRIV_M;
        end
      end else if (xret_valid) begin
        if (xret_machine) begin
          status_mie  <= status_mpie;
          status_mpie <= 1'b1;
          status_mpp  <= 2'b00;
          if (status_mpp != 2'b11) status_mprv <= 1'b0;
          priv_q <= priv_e'(status_mpp);
        end else begin
          status_sie  <= status_spie;
          status_spie <= 1'b1;
          status_spp  <= 1'b0;
          status_mprv <= 1'b0;
          priv_q      <= status_spp ? PRIV_S : PRIV_U;
        end
      end
    end
  end

  // interrupt selection, registered
  logic [16:0] pending;
  logic [16:0] chosen;
  logic        machine_enabled;
  logic        supervisor_enabled;
  logic [ 4:0] chosen_code;

  always_comb begin
    pending            = mip_value & mie;
    machine_enabled    = (priv_q != PRIV_M) || status_mie;
    supervisor_enabled = (priv_q == PRIV_U) || ((priv_q == PRIV_S) && status_sie);
    chosen             = machine_enabled ? (pending & ~mideleg) : '0;
    if (chosen == '0) chosen = supervisor_enabled ? (pending & mideleg) : '0;

    // meip, msip, mtip, seip, ssip, stip, then the bus error
    if (chosen[IRQ_M_EXT]) chosen_code = 5'(IRQ_M_EXT);
    else if (chosen[IRQ_M_SOFT]) chosen_code = 5'(IRQ_M_SOFT);
    else if (chosen[IRQ_M_TIMER]) chosen_code = 5'(IRQ_M_TIMER);
    else if (chosen[IRQ_S_EXT]) chosen_code = 5'(IRQ_S_EXT);
    else if (chosen[IRQ_S_SOFT]) chosen_code = 5'(IRQ_S_SOFT);
    else if (chosen[IRQ_S_TIMER]) chosen_code = 5'(IRQ_S_TIMER);
    else chosen_code = 5'(IRQ_BUS_ERROR);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_pending <= 1'b0;
      irq_code    <= '0;
      wfi_wake    <= 1'b0;
    end else begin
      irq_pending <= (chosen != '0);
      irq_code    <= chosen_code;
      wfi_wake    <= (pending != '0);
    end
  end

  // outputs
  assign priv          = priv_q;
  assign tsr           = status_tsr;
  assign tw            = status_tw;
  assign tvm           = status_tvm;
  assign count_inhibit = mcountinhibit;

  // The counters decode the low bits of each selector. Whether the bits above them are all zero is
  // kept in a flag at the write, so the wide compare stays off the counting path.
  always_comb begin
    for (int i = 0; i < NumHpm; i++) begin
      hpm_event[i] = {mhpmevent_high[i], mhpmevent[i][HpmEventW-1:0]};
    end
  end

  assign csr.priv      = priv_q;
  assign csr.ls_priv   = status_mprv ? priv_e'(status_mpp) : priv_q;
  assign csr.sum       = status_sum;
  assign csr.mxr       = status_mxr;
  assign csr.satp_mode = satp_mode;
  assign csr.satp_asid = satp_asid;
  assign csr.satp_ppn  = 44'(satp_ppn);
  assign csr.adue      = menvcfg_adue;
  assign csr.frm       = frm;
  assign csr.fs        = status_fs;
  assign csr.pmpcfg    = pmpcfg;
  assign csr.tlb_flush = tlb_flush_q;

  always_comb begin
    for (int i = 0; i < NUM_PMP; i++) begin
      csr.pmpaddr[i] = 54'(pmpaddr[i]);
    end
  end

endmodule
