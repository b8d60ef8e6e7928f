package dgf_pkg;

  // widths
  localparam int XLEN = 64;
  localparam int VADDR_W = 48;
  localparam int PADDR_W = 40;
  localparam int ILEN = 32;
  localparam int LINE_BYTES = 64;
  localparam int LINE_OFFSET_W = 6;
  localparam int PAGE_OFFSET_W = 12;
  localparam int VPN_W = VADDR_W - PAGE_OFFSET_W;
  localparam int PPN_W = PADDR_W - PAGE_OFFSET_W;
  localparam int FETCH_BYTES = 32;
  localparam int FETCH_HALFWORDS = FETCH_BYTES / 2;
  localparam int FETCH_OFFSET_W = 5;

  // widths of the machine
  localparam int DECODE_WIDTH = 4;
  localparam int RENAME_WIDTH = 4;
  localparam int DISPATCH_UOPS = 6;
  localparam int COMMIT_WIDTH = 4;
  localparam int QUEUE_WRITES = 2;

  // physical registers
  localparam int INT_PREGS = 144;
  localparam int FP_PREGS = 96;
  localparam int PREG_W = 8;
  localparam int INT_FREE_DEPTH = INT_PREGS - 1;
  localparam int FP_FREE_DEPTH = FP_PREGS - 32;

  // queues
  localparam int ROB_DEPTH = 160;
  localparam int ROB_IDX_W = 8;
  localparam int LQ_DEPTH = 48;
  localparam int LQ_IDX_W = 6;
  localparam int SQ_DEPTH = 32;
  localparam int SQ_IDX_W = 5;
  localparam int NUM_CHECKPOINTS = 12;
  localparam int CHECKPOINT_W = 4;
  localparam int FTQ_DEPTH = 16;
  localparam int FTQ_IDX_W = 4;
  localparam int BRQ_DEPTH = 32;
  localparam int BRQ_IDX_W = 5;
  localparam int RAS_DEPTH = 16;
  localparam int RAS_IDX_W = 4;
  localparam int GHIST_W = 64;
  localparam int GHIST_PTR_W = 8;

  // memory system
  localparam int DC_MSHRS = 10;
  localparam int DC_MSHR_W = 4;
  localparam int L2_MSHRS = 16;
  localparam int AXI_ID_W = 5;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int BEATS_PER_LINE = LINE_BYTES * 8 / AXI_DATA_W;
  localparam int L2_REQ_ID_W = 4;
  localparam logic [AXI_ID_W-1:0] AXI_UNCACHED_ID = 5'd16;
  localparam int NUM_PMP = 16;

  // issue pipes
  localparam int NUM_PIPES = 8;
  localparam int NUM_INT_WB = 5;
  localparam int NUM_FP_WB = 3;

  // basic types
  typedef logic [XLEN-1:0] xlen_t;
  typedef logic [PADDR_W-1:0] paddr_t;
  typedef logic [PREG_W-1:0] preg_t;
  typedef logic [NUM_CHECKPOINTS-1:0] brmask_t;
  typedef logic [CHECKPOINT_W-1:0] brtag_t;
  typedef logic [FTQ_IDX_W-1:0] ftq_idx_t;
  typedef logic [BRQ_IDX_W-1:0] brq_idx_t;
  typedef logic [4:0] areg_t;

  // a pc or address: 48 bits and a flag set when the full 64-bit value is
  // not a sign extension of bit 47, or lies outside what the mode allows
  typedef struct packed {
    logic               invalid;
    logic [VADDR_W-1:0] addr;
  } vaddr_t;

  // ages: index plus a wrap bit toggled on each pass round the queue
  typedef struct packed {
    logic                 wrap;
    logic [ROB_IDX_W-1:0] idx;
  } rob_id_t;

  typedef struct packed {
    logic                wrap;
    logic [LQ_IDX_W-1:0] idx;
  } lq_id_t;

  typedef struct packed {
    logic                wrap;
    logic [SQ_IDX_W-1:0] idx;
  } sq_id_t;

  typedef enum logic [2:0] {
    PIPE_ALU0   = 3'd0,
    PIPE_ALU1   = 3'd1,
    PIPE_ALUBR  = 3'd2,
    PIPE_MULDIV = 3'd3,
    PIPE_LD     = 3'd4,
    PIPE_ST     = 3'd5,
    PIPE_FP0    = 3'd6,
    PIPE_FP1    = 3'd7
  } pipe_e;

  // integer write ports
  typedef enum logic [2:0] {
    IWB_ALU0   = 3'd0,
    IWB_ALU1   = 3'd1,
    IWB_ALUBR  = 3'd2,
    IWB_LD     = 3'd3,
    IWB_SHARED = 3'd4
  } int_wb_e;

  // fp write ports
  typedef enum logic [1:0] {
    FWB_FP0 = 2'd0,
    FWB_FP1 = 2'd1,
    FWB_LD  = 2'd2
  } fp_wb_e;

  // functional unit of a macro-op
  typedef enum logic [4:0] {
    FU_ALU    = 5'd0,   // alu0, alu1 or alu-br
    FU_BRANCH = 5'd1,   // conditional branches, jal, jalr; alu-br
    FU_CSR    = 5'd2,   // csr access; alu-br at the head
    FU_MUL    = 5'd3,
    FU_DIV    = 5'd4,
    FU_I2F    = 5'd5,   // int to fp moves and conversions; issued on mul-div
    FU_LOAD   = 5'd6,
    FU_STORE  = 5'd7,   // cracks into sta and std
    FU_AMO    = 5'd8,   // amo, lr, sc; sta and std with a result
    FU_FMA    = 5'd9,   // fp0
    FU_FADD   = 5'd10,  // fp1
    FU_FMISC  = 5'd11,  // fp1: compare, min/max, sign inject, classify, moves
    FU_FCVT   = 5'd12,  // fp1: fp to fp and fp to int
    FU_FDIV   = 5'd13,  // fp1: divide and square root
    FU_SYSTEM = 5'd14,  // ecall, ebreak, xret, wfi, fences, sfence.vma
    FU_NONE   = 5'd15   // zero idioms, nops and faulting macro-ops
  } fu_e;

  // integer alu operations (alu pipes)
  typedef enum logic [5:0] {
    ALU_ADD,
    ALU_SUB,
    ALU_SLL,
    ALU_SLT,
    ALU_SLTU,
    ALU_XOR,
    ALU_SRL,
    ALU_SRA,
    ALU_OR,
    ALU_AND,
    ALU_ADDW,
    ALU_SUBW,
    ALU_SLLW,
    ALU_SRLW,
    ALU_SRAW,
    ALU_AUIPC,
    ALU_SH1ADD,
    ALU_SH2ADD,
    ALU_SH3ADD,
    ALU_ADDUW,
    ALU_SH1ADDUW,
    ALU_SH2ADDUW,
    ALU_SH3ADDUW,
    ALU_SLLIUW,
    ALU_ANDN,
    ALU_ORN,
    ALU_XNOR,
    ALU_CLZ,
    ALU_CLZW,
    ALU_CTZ,
    ALU_CTZW,
    ALU_CPOP,
    ALU_CPOPW,
    ALU_MAX,
    ALU_MAXU,
    ALU_MIN,
    ALU_MINU,
    ALU_SEXTB,
    ALU_SEXTH,
    ALU_ZEXTH,
    ALU_ROL,
    ALU_ROLW,
    ALU_ROR,
    ALU_RORW,
    ALU_ORCB,
    ALU_REV8
  } alu_op_e;

  // branch conditions; CMP_* test a fused compare result against zero
  typedef enum logic [3:0] {
    BR_EQ,
    BR_NE,
    BR_LT,
    BR_GE,
    BR_LTU,
    BR_GEU,
    BR_JAL,
    BR_JALR,
    BR_CMP_EQZ,
    BR_CMP_NEZ
  } br_cond_e;

  typedef enum logic [2:0] {
    FUSE_NONE,
    FUSE_LUI_ADDI,
    FUSE_AUIPC_JALR,
    FUSE_SHIFT_ADD,
    FUSE_CMP_BRANCH
  } fuse_e;

  // multiply and divide operations
  typedef enum logic [3:0] {
    MD_MUL,
    MD_MULH,
    MD_MULHSU,
    MD_MULHU,
    MD_MULW,
    MD_DIV,
    MD_DIVU,
    MD_REM,
    MD_REMU,
    MD_DIVW,
    MD_DIVUW,
    MD_REMW,
    MD_REMUW
  } md_op_e;

  // csr operations
  typedef enum logic [1:0] {
    CSR_RW,
    CSR_RS,
    CSR_RC
  } csr_op_e;

  // system operations
  typedef enum logic [3:0] {
    SYS_ECALL,
    SYS_EBREAK,
    SYS_MRET,
    SYS_SRET,
    SYS_WFI,
    SYS_FENCE,
    SYS_FENCE_TSO,
    SYS_FENCE_I,
    SYS_SFENCE_VMA
  } sys_op_e;

  // memory operation sizes
  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2,
    SIZE_D = 2'd3
  } mem_size_e;

  typedef enum logic [3:0] {
    AMO_LR,
    AMO_SC,
    AMO_SWAP,
    AMO_ADD,
    AMO_XOR,
    AMO_AND,
    AMO_OR,
    AMO_MIN,
    AMO_MAX,
    AMO_MINU,
    AMO_MAXU
  } amo_op_e;

  // fp operations; fmt selects single or double
  typedef enum logic [4:0] {
    FP_MADD,
    FP_MSUB,
    FP_NMSUB,
    FP_NMADD,
    FP_MUL,
    FP_ADD,
    FP_SUB,
    FP_DIV,
    FP_SQRT,
    FP_SGNJ,
    FP_SGNJN,
    FP_SGNJX,
    FP_MIN,
    FP_MAX,
    FP_EQ,
    FP_LT,
    FP_LE,
    FP_CLASS,
    FP_MV_X_F,   // fp bits to integer register
    FP_MV_F_X,   // integer bits to fp register
    FP_CVT_F_F,  // between formats
    FP_CVT_I_F,  // fp to integer
    FP_CVT_F_I   // integer to fp
  } fp_op_e;

  typedef enum logic [1:0] {
    FMT_S = 2'd0,
    FMT_D = 2'd1
  } fp_fmt_e;

  // integer type of a conversion
  typedef enum logic [1:0] {
    CVT_W  = 2'd0,
    CVT_WU = 2'd1,
    CVT_L  = 2'd2,
    CVT_LU = 2'd3
  } cvt_int_e;

  // the operation of a macro-op, interpreted by its functional unit
  typedef logic [5:0] op_t;

  // exception causes
  typedef enum logic [4:0] {
    EXC_INSN_MISALIGNED  = 5'd0,
    EXC_INSN_ACCESS      = 5'd1,
    EXC_ILLEGAL          = 5'd2,
    EXC_BREAKPOINT       = 5'd3,
    EXC_LOAD_MISALIGNED  = 5'd4,
    EXC_LOAD_ACCESS      = 5'd5,
    EXC_STORE_MISALIGNED = 5'd6,
    EXC_STORE_ACCESS     = 5'd7,
    EXC_ECALL_U          = 5'd8,
    EXC_ECALL_S          = 5'd9,
    EXC_ECALL_M          = 5'd11,
    EXC_INSN_PAGE        = 5'd12,
    EXC_LOAD_PAGE        = 5'd13,
    EXC_STORE_PAGE       = 5'd15
  } exc_cause_e;

  // interrupt causes
  localparam int IRQ_S_SOFT = 1;
  localparam int IRQ_M_SOFT = 3;
  localparam int IRQ_S_TIMER = 5;
  localparam int IRQ_M_TIMER = 7;
  localparam int IRQ_S_EXT = 9;
  localparam int IRQ_M_EXT = 11;
  localparam int IRQ_BUS_ERROR = 16;

  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  // exception carried with a macro-op or reported at completion
  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
  } exc_t;

  // fetch-side fault of a macro-op; tval_upper names the second halfword
  // of an instruction that straddles into a faulting block
  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
    logic       tval_upper;
  } fetch_fault_t;

  // prediction attached to a control-flow macro-op
  typedef struct packed {
    logic     taken;
    vaddr_t   target;
    ftq_idx_t ftq;
    logic     brq_valid;
    brq_idx_t brq;
  } pred_t;

  // operation fields common to every stage after decode
  // op holds alu_op_e, md_op_e, csr_op_e, sys_op_e, amo_op_e or fp_op_e by fu.
  // br_offset is relative to the macro-op's own pc, also for a fused
  // compare and branch. imm holds: the sign-extended immediate; for a csr,
  // zimm in imm[4:0] with imm[5] set for the immediate form; for a
  // conversion, cvt_int_e in imm[1:0] and the source format in imm[2]; for
  // an amo, aq and rl in imm[1:0].
  typedef struct packed {
    fu_e         fu;
    op_t         op;
    br_cond_e    br_cond;
    fuse_e       fuse;
    logic [31:0] imm;
    logic [20:0] br_offset;
    logic        rvc;
    logic        rvc2;
    mem_size_e   mem_size;
    logic        mem_unsigned;
    fp_fmt_e     fp_fmt;
    logic [2:0]  rm;
    logic [11:0] csr_addr;
    logic        serialize;
    logic        zero_idiom;
  } op_fields_t;

  // decoded macro-op, decode to rename
  typedef struct packed {
    vaddr_t       pc;
    logic [31:0]  insn;
    logic [31:0]  insn2;
    op_fields_t   f;
    areg_t        rs1;
    logic         rs1_valid;
    logic         rs1_fp;
    areg_t        rs2;
    logic         rs2_valid;
    logic         rs2_fp;
    areg_t        rs3;
    logic         rs3_valid;
    areg_t        rd;
    logic         rd_valid;
    logic         rd_fp;
    pred_t        pred;
    fetch_fault_t fault;
  } macro_op_t;

  // renamed macro-op, rename to dispatch
  typedef struct packed {
    macro_op_t m;
    preg_t     psrc1;
    preg_t     psrc2;
    preg_t     psrc3;
    logic      psrc1_ready;
    logic      psrc2_ready;
    logic      psrc3_ready;
    preg_t     pdst;
    preg_t     old_pdst;
    brmask_t   brmask;
    logic      brtag_valid;
    brtag_t    brtag;
  } renamed_op_t;

  typedef enum logic [1:0] {
    UOP_MAIN = 2'd0,  // the one micro-op of an uncracked macro-op
    UOP_STA  = 2'd1,
    UOP_STD  = 2'd2
  } uop_part_e;

  // micro-op written into an issue queue
  typedef struct packed {
    op_fields_t f;
    uop_part_e  part;
    pipe_e      pipe;
    vaddr_t     pc;
    pred_t      pred;
    preg_t      psrc1;
    logic       psrc1_valid;
    logic       psrc1_fp;
    logic       psrc1_ready;
    preg_t      psrc2;
    logic       psrc2_valid;
    logic       psrc2_fp;
    logic       psrc2_ready;
    preg_t      psrc3;
    logic       psrc3_valid;
    logic       psrc3_ready;
    preg_t      pdst;
    logic       pdst_valid;
    logic       pdst_fp;
    rob_id_t    rob;
    lq_id_t     lq;
    sq_id_t     sq;
    brmask_t    brmask;
    logic       brtag_valid;
    brtag_t     brtag;
  } uop_t;

  // ages
  function automatic logic rob_older(rob_id_t a, rob_id_t b);
    return (a.wrap == b.wrap) ? (a.idx < b.idx) : (a.idx > b.idx);
  endfunction

  // kill and clear on branch resolution
  function automatic logic killed_by(brmask_t mask, logic kill_valid, brtag_t tag);
    return kill_valid && mask[tag];
  endfunction

  function automatic brmask_t clear_tag(brmask_t mask, logic clear_valid, brtag_t tag);
    brmask_t cleared;
    cleared = mask;
    if (clear_valid) cleared[tag] = 1'b0;
    return cleared;
  endfunction

  // full 64-bit value of a carried address
  function automatic xlen_t vaddr_sext(vaddr_t a);
    return {{(XLEN - VADDR_W) {a.addr[VADDR_W-1]}}, a.addr};
  endfunction

  // main memory ranges and the PMAs
  localparam logic [PADDR_W-1:0] MAIN0_BASE_DEFAULT = 40'h00_8000_0000;
  localparam logic [PADDR_W-1:0] MAIN0_SIZE_DEFAULT = 40'h00_1000_0000;
  localparam logic [PADDR_W-1:0] MAIN1_BASE_DEFAULT = 40'h00_0000_0000;
  localparam logic [PADDR_W-1:0] MAIN1_SIZE_DEFAULT = 40'h00_0000_0000;

  // csr numbers
  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;
  localparam logic [11:0] CSR_CYCLE = 12'hC00;
  localparam logic [11:0] CSR_TIME = 12'hC01;
  localparam logic [11:0] CSR_INSTRET = 12'hC02;
  localparam logic [11:0] CSR_HPMCOUNTER3 = 12'hC03;
  localparam logic [11:0] CSR_SSTATUS = 12'h100;
  localparam logic [11:0] CSR_SIE = 12'h104;
  localparam logic [11:0] CSR_STVEC = 12'h105;
  localparam logic [11:0] CSR_SCOUNTEREN = 12'h106;
  localparam logic [11:0] CSR_SENVCFG = 12'h10A;
  localparam logic [11:0] CSR_SSCRATCH = 12'h140;
  localparam logic [11:0] CSR_SEPC = 12'h141;
  localparam logic [11:0] CSR_SCAUSE = 12'h142;
  localparam logic [11:0] CSR_STVAL = 12'h143;
  localparam logic [11:0] CSR_SIP = 12'h144;
  localparam logic [11:0] CSR_SATP = 12'h180;
  localparam logic [11:0] CSR_MSTATUS = 12'h300;
  localparam logic [11:0] CSR_MISA = 12'h301;
  localparam logic [11:0] CSR_MEDELEG = 12'h302;
  localparam logic [11:0] CSR_MIDELEG = 12'h303;
  localparam logic [11:0] CSR_MIE = 12'h304;
  localparam logic [11:0] CSR_MTVEC = 12'h305;
  localparam logic [11:0] CSR_MCOUNTEREN = 12'h306;
  localparam logic [11:0] CSR_MENVCFG = 12'h30A;
  localparam logic [11:0] CSR_MCOUNTINHIBIT = 12'h320;
  localparam logic [11:0] CSR_MHPMEVENT3 = 12'h323;
  localparam logic [11:0] CSR_MSCRATCH = 12'h340;
  localparam logic [11:0] CSR_MEPC = 12'h341;
  localparam logic [11:0] CSR_MCAUSE = 12'h342;
  localparam logic [11:0] CSR_MTVAL = 12'h343;
  localparam logic [11:0] CSR_MIP = 12'h344;
  localparam logic [11:0] CSR_PMPCFG0 = 12'h3A0;
  localparam logic [11:0] CSR_PMPCFG2 = 12'h3A2;
  localparam logic [11:0] CSR_PMPADDR0 = 12'h3B0;
  localparam logic [11:0] CSR_MCYCLE = 12'hB00;
  localparam logic [11:0] CSR_MINSTRET = 12'hB02;
  localparam logic [11:0] CSR_MHPMCOUNTER3 = 12'hB03;
  localparam logic [11:0] CSR_MVENDORID = 12'hF11;
  localparam logic [11:0] CSR_MARCHID = 12'hF12;
  localparam logic [11:0] CSR_MIMPID = 12'hF13;
  localparam logic [11:0] CSR_MHARTID = 12'hF14;
  localparam logic [11:0] CSR_MCONFIGPTR = 12'hF15;
  localparam logic [11:0] CSR_MBUSERR = 12'h7C0;

  // mbuserr fields
  localparam int MBUSERR_VALID_BIT = 63;
  localparam int MBUSERR_KIND_LSB = 60;
  localparam int MBUSERR_OVERFLOW_BIT = 59;
  localparam logic [2:0] BUSERR_WRITEBACK = 3'd1;
  localparam logic [2:0] BUSERR_UNCACHED_STORE = 3'd2;
  localparam logic [2:0] BUSERR_STORE_FILL = 3'd3;

  // requests from the l1 caches to the l2
  typedef enum logic [2:0] {
    MEM_READ_LINE  = 3'd0,
    MEM_WRITE_LINE = 3'd1,
    MEM_READ_IO    = 3'd2,
    MEM_WRITE_IO   = 3'd3,
    MEM_PREFETCH   = 3'd4
  } mem_kind_e;

  // kinds of access seen by a tlb
  typedef enum logic [1:0] {
    ACCESS_FETCH = 2'd0,
    ACCESS_LOAD  = 2'd1,
    ACCESS_STORE = 2'd2
  } access_e;

  // a translation as filled into an l1 tlb
  typedef struct packed {
    logic [PPN_W-1:0] ppn;
    logic [1:0]       level;
    logic             identity;
    logic             split;
    logic             r;
    logic             w;
    logic             x;
    logic             u;
    logic             a;
    logic             d;
    logic             pmp_r;
    logic             pmp_w;
    logic             pmp_x;
    logic             io;
  } tlb_entry_t;

  // axi
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // dispatch slot classes; a queue's class is SLOT_ALU0 plus its pipe
  typedef enum logic [4:0] {
    SLOT_FILLED         = 5'd0,
    SLOT_EMPTY_REDIRECT = 5'd1,
    SLOT_EMPTY          = 5'd2,
    SLOT_ROB            = 5'd3,
    SLOT_ALU0           = 5'd4,
    SLOT_ALU1           = 5'd5,
    SLOT_ALUBR          = 5'd6,
    SLOT_MULDIV         = 5'd7,
    SLOT_LD             = 5'd8,
    SLOT_ST             = 5'd9,
    SLOT_FP0            = 5'd10,
    SLOT_FP1            = 5'd11,
    SLOT_LQ             = 5'd12,
    SLOT_SQ             = 5'd13,
    SLOT_REGISTERS      = 5'd14,
    SLOT_CHECKPOINTS    = 5'd15,
    SLOT_RECORDS        = 5'd16
  } slot_class_e;

  localparam int SLOT_CLASSES = 17;

  // dispatch's classes of a macro-op, formed in rename's R2 so that dispatch reads them from a
  // register; an alu micro-op names ALU0 until dispatch balances the twins
  typedef struct packed {
    logic  no_uop;
    logic  load;
    logic  store;
    logic  alu;
    pipe_e pipe;
  } steer_t;

  function automatic steer_t macro_steer(macro_op_t m);
    steer_t steer;
    steer.no_uop = m.f.zero_idiom || m.fault.valid || m.f.fu == FU_NONE ||
        (m.f.fu == FU_SYSTEM && m.f.op != 6'(SYS_SFENCE_VMA));
    steer.load = !steer.no_uop &&
        (m.f.fu == FU_LOAD || (m.f.fu == FU_AMO && m.f.op == 6'(AMO_LR)));
    steer.store = !steer.no_uop &&
        (m.f.fu == FU_STORE || (m.f.fu == FU_AMO && m.f.op != 6'(AMO_LR)));
    case (m.f.fu)
      FU_BRANCH, FU_CSR, FU_SYSTEM: steer.pipe = PIPE_ALUBR;
      FU_MUL, FU_DIV, FU_I2F: steer.pipe = PIPE_MULDIV;
      FU_LOAD, FU_STORE, FU_AMO: steer.pipe = steer.load ? PIPE_LD : PIPE_ST;
      FU_FMA: steer.pipe = PIPE_FP0;
      FU_FADD, FU_FMISC, FU_FCVT, FU_FDIV: steer.pipe = PIPE_FP1;
      default: steer.pipe = PIPE_ALU0;
    endcase
    steer.alu = !steer.no_uop && steer.pipe == PIPE_ALU0;
    return steer;
  endfunction

endpackage
