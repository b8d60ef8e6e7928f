package dgf_issue_pkg;
  import dgf_pkg::*;

  // lanes leaving the queues; the st queue feeds two
  localparam int LANES = 9;
  localparam int LANE_ALU0 = 0;
  localparam int LANE_ALU1 = 1;
  localparam int LANE_ALUBR = 2;
  localparam int LANE_MULDIV = 3;
  localparam int LANE_LD = 4;
  localparam int LANE_STA = 5;
  localparam int LANE_STD = 6;
  localparam int LANE_FP0 = 7;
  localparam int LANE_FP1 = 8;

  // lanes 0 to 4 share the six integer read ports
  localparam int SHARED_LANES = 5;
  localparam int SHARED_PORTS = 6;
  localparam int PORT_W = 3;

  localparam int SRCS = 3;
  localparam int QUEUE_INDEX_W = 4;

  // internal wakeups and cancels
  localparam int INT_WAKES = 6;
  // the three alu lanes wake on entries 0 to 2
  localparam int WAKE_ALU0 = 0;
  localparam int WAKE_CSR = 3;
  localparam int WAKE_SHARED = 4;
  localparam int WAKE_LD = 5;
  localparam int FP_WAKES = 3;
  // the queues see the csr wake in alu-br's slot
  localparam int QUEUE_INT_WAKES = 5;
  localparam int QUEUE_WAKE_SHARED = 3;
  localparam int QUEUE_WAKE_LD = 4;
  localparam int INT_CANCELS = 4;

  // write-slot reservation: a result selected with latency 2 or 3 writes
  // five or six cycles after select
  localparam int SLOT_AHEAD = 6;

  // where an operand comes from
  typedef enum logic [1:0] {
    SRC_NONE = 2'd0,
    SRC_FILE = 2'd1,
    SRC_RF2  = 2'd2,
    SRC_EX   = 2'd3
  } src_kind_e;

  // a result becomes visible on its write port four cycles after its wakeup:
  // a consumer selected one cycle after the wakeup takes it in EX, two cycles
  // after in RF2, and later from the file
  localparam logic [1:0] AGE_EX = 2'd1;
  localparam logic [1:0] AGE_RF2 = 2'd2;
  localparam logic [1:0] AGE_FILE = 2'd3;

  typedef struct packed {
    logic              valid;
    preg_t             pdst;
    logic [PORT_W-1:0] port;
  } wake_t;

  typedef struct packed {
    logic  valid;
    preg_t pdst;
  } cancel_t;

  typedef struct packed {
    logic              ready;
    logic [1:0]        age;
    logic [PORT_W-1:0] port;
  } src_state_t;

  // a micro-op on its way from select to EX
  typedef struct packed {
    logic                        valid;
    logic                        dead;
    logic [QUEUE_INDEX_W-1:0]    index;
    uop_t                        uop;
    src_kind_e [SRCS-1:0]        kind;
    logic [SRCS-1:0][PORT_W-1:0] port;
  } lane_op_t;

  // helpers read a few fields of a micro-op
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic src_valid(uop_t u, int s);
    case (s)
      0: return u.psrc1_valid;
      1: return u.psrc2_valid;
      default: return u.psrc3_valid;
    endcase
  endfunction

  function automatic logic src_fp(uop_t u, int s);
    case (s)
      0: return u.psrc1_fp;
      1: return u.psrc2_fp;
      default: return 1'b1;
    endcase
  endfunction

  function automatic preg_t src_preg(uop_t u, int s);
    case (s)
      0: return u.psrc1;
      1: return u.psrc2;
      default: return u.psrc3;
    endcase
  endfunction

  // sources a lane reads
  function automatic logic lane_reads(int lane, uop_t u, int s);
    if (!src_valid(u, s)) return 1'b0;
    case (lane)
      LANE_LD, LANE_STA: return s == 0;
      LANE_STD: return s == 1;
      LANE_FP0: return 1'b1;
      default: return s != 2;
    endcase
  endfunction

  function automatic int lane_of(pipe_e pipe, uop_part_e part);
    case (pipe)
      PIPE_ALU0: return LANE_ALU0;
      PIPE_ALU1: return LANE_ALU1;
      PIPE_ALUBR: return LANE_ALUBR;
      PIPE_MULDIV: return LANE_MULDIV;
      PIPE_LD: return LANE_LD;
      PIPE_ST: return (part == UOP_STD) ? LANE_STD : LANE_STA;
      PIPE_FP0: return LANE_FP0;
      default: return LANE_FP1;
    endcase
  endfunction

  function automatic logic is_head_op(uop_t u);
    return u.f.fu == FU_CSR || (u.f.fu == FU_SYSTEM && u.f.op == op_t'(SYS_SFENCE_VMA));
  endfunction

  // fp1 results written two cycles after EX starts; the rest take three
  function automatic logic fp1_short(uop_t u);
    return u.f.fu == FU_FMISC;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
