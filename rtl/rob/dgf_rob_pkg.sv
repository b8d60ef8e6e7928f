package dgf_rob_pkg;
  import dgf_pkg::*;

  // completion ports in the order dgf_rob numbers them
  localparam int NumDonePorts = 8;
  localparam int PortMulDiv = 3;
  localparam int PortFp0 = 6;
  localparam int PortFp1 = 7;

  // programmable counters
  localparam int HpmFirst = 3;
  localparam int NumHpm = 6;

  // an event selector as the counters decode it: its low bits, topped by a bit that is set when
  // any higher bit of the selector is
  localparam int HpmEventW = 6;
  typedef logic [HpmEventW:0] hpm_event_t;

  // entry array banks, one per commit slot
  localparam int RobBanks = COMMIT_WIDTH;
  localparam int RobRows = ROB_DEPTH / RobBanks;
  localparam int RobRowW = $clog2(RobRows);
  localparam int RobBankW = $clog2(RobBanks);

  typedef logic [ROB_IDX_W:0] rob_count_t;

  // work a macro-op does at the head
  typedef enum logic [3:0] {
    KIND_PLAIN,
    KIND_CSR,
    KIND_ECALL,
    KIND_EBREAK,
    KIND_MRET,
    KIND_SRET,
    KIND_WFI,
    KIND_FENCE,
    KIND_FENCE_I,
    KIND_SFENCE,
    KIND_ATOMIC
  } head_kind_e;

  // what dispatch writes into the entry array
  typedef struct packed {
    vaddr_t      pc;
    logic [31:0] insn;
    logic [31:0] insn2;
    logic        fused;
    logic        rvc;
    logic        rvc2;
    head_kind_e  kind;
    logic        serialize;
    logic        rd_valid;
    logic        rd_fp;
    areg_t       rd;
    preg_t       pdst;
    preg_t       old_pdst;
    logic        load;
    logic        store;
    logic        record;
  } rob_entry_t;

  // the oldest exception or replay in flight
  typedef struct packed {
    logic    valid;
    rob_id_t rob;
    logic    replay;
    logic    [4:0] cause;
    xlen_t   tval;
  } rob_event_t;

  // id n places younger
  function automatic rob_id_t rob_add(rob_id_t id, logic [ROB_IDX_W-1:0] n);
    logic [ROB_IDX_W:0] sum;
    rob_id_t result;
    sum = {1'b0, id.idx} + {1'b0, n};
    if (sum >= (ROB_IDX_W + 1)'(ROB_DEPTH)) begin
      result.idx  = ROB_IDX_W'(sum - (ROB_IDX_W + 1)'(ROB_DEPTH));
      result.wrap = ~id.wrap;
    end else begin
      result.idx  = sum[ROB_IDX_W-1:0];
      result.wrap = id.wrap;
    end
    return result;
  endfunction

  // entries from 'from' up to 'to'; at least the depth when 'to' is older
  function automatic logic [ROB_IDX_W:0] rob_distance(rob_id_t from, rob_id_t to);
    logic [ROB_IDX_W:0] distance;
    distance = {1'b0, to.idx} - {1'b0, from.idx};
    if (to.wrap != from.wrap) distance = distance + (ROB_IDX_W + 1)'(ROB_DEPTH);
    return distance;
  endfunction

  // a 64-bit pc as the 48-bit form with its invalid flag
  function automatic vaddr_t vaddr_from_full(xlen_t value);
    vaddr_t result;
    result.addr = value[VADDR_W-1:0];
    result.invalid = !((&value[XLEN-1:VADDR_W-1]) || !(|value[XLEN-1:VADDR_W-1]));
    return result;
  endfunction

endpackage
