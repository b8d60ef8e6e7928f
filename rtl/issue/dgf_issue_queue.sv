module dgf_issue_queue
  import dgf_pkg::*;
  import dgf_issue_pkg::*;
#(
    parameter pipe_e PIPE = PIPE_ALU0,
    parameter int DEPTH = 8,
    parameter int SELECTS = 1,
    // write ports whose result the pipe itself can take in EX
    parameter logic [NUM_INT_WB-1:0] INT_EX_PORTS = '1,
    parameter logic [NUM_FP_WB-1:0] FP_EX_PORTS = '1
) (
    input logic clk,
    input logic rst_n,

    input  logic [QUEUE_WRITES-1:0] write_valid,
    input  uop_t [QUEUE_WRITES-1:0] write_uop,
    output logic [             3:0] used,
    output logic [             3:0] free,

    input wake_t   [QUEUE_INT_WAKES-1:0] int_wake,
    input wake_t   [       FP_WAKES-1:0] fp_wake,
    input wake_t   [QUEUE_INT_WAKES-1:0] int_wake_last,
    input wake_t   [       FP_WAKES-1:0] fp_wake_last,
    input cancel_t [    INT_CANCELS-1:0] int_cancel,
    input cancel_t                       fp_cancel,
    input cancel_t                       load_cancel,

    input  logic    [SELECTS-1:0] select_block,
    input  logic                  head_valid,
    input  rob_id_t               head,
    input  logic                  divide_ok,
    input  logic                  int_short_ok,
    input  logic                  int_long_ok,
    input  logic                  fp_short_ok,
    input  logic                  fp_long_ok,
    output logic                  want_int_long,
    output logic                  want_fp_long,

    output logic [SELECTS-1:0]                                select_valid,
    output logic [SELECTS-1:0][QUEUE_INDEX_W-1:0]             select_index,
    output uop_t [SELECTS-1:0]                                select_uop,
    output logic [SELECTS-1:0][         SRCS-1:0][       1:0] select_age,
    output logic [SELECTS-1:0][         SRCS-1:0][PORT_W-1:0] select_port,
    output logic [SELECTS-1:0][         SRCS-1:0]             select_cancel,
    output logic [SELECTS-1:0]                                select_kill,
    output logic [SELECTS-1:0][         SRCS-1:0]             select_reads,
    output logic [SELECTS-1:0]                                select_wake,
    output preg_t [SELECTS-1:0]                               select_pdst,

    // a load cancel on the sources of the micro-ops in RF1, from their still valid entries
    input  logic [SELECTS-1:0][QUEUE_INDEX_W-1:0] check_index,
    output logic [SELECTS-1:0][         SRCS-1:0] check_load_cancel,
    output uop_t [SELECTS-1:0]                    check_uop,

    // the rest of a micro-op is read again in RF2, from its still valid entry
    input  logic [SELECTS-1:0][QUEUE_INDEX_W-1:0] payload_index,
    output uop_t [SELECTS-1:0]                    payload_uop,

    input logic [SELECTS-1:0]                    rearm_valid,
    input logic [SELECTS-1:0][QUEUE_INDEX_W-1:0] rearm_index,
    input logic [SELECTS-1:0]                    retry_valid,
    input logic [SELECTS-1:0][QUEUE_INDEX_W-1:0] retry_index,
    // a release that is withdrawn late in the cycle, when the load pipe replays its micro-op
    input logic [SELECTS-1:0]                    release_valid,
    input logic [SELECTS-1:0]                    release_hold,
    input logic [SELECTS-1:0][QUEUE_INDEX_W-1:0] release_index,

    dgf_branch_if.sink branch,
    dgf_flush_if.sink  flush
);

  localparam int CountW = 4;
  localparam int IndexW = $clog2(DEPTH);

  typedef logic [DEPTH-1:0] entry_mask_t;

  logic        [DEPTH-1:0]           valid_q;
  logic        [DEPTH-1:0]           issued_q;
  uop_t        [DEPTH-1:0]           uop_q;
  src_state_t  [DEPTH-1:0][SRCS-1:0] src_q;
  entry_mask_t [DEPTH-1:0]           older_q;
  entry_mask_t [DEPTH-1:0]           older_upper_q;
  uop_t        [DEPTH-1:0]           payload_q;
  brmask_t     [DEPTH-1:0]           brmask_q;
  logic        [DEPTH-1:0]           entry_write;
  logic        [DEPTH-1:0]           entry_take;
  uop_t        [DEPTH-1:0]           entry_data;

  logic        [DEPTH-1:0]           valid_d;
  logic        [DEPTH-1:0]           issued_d;
  uop_t        [DEPTH-1:0]           uop_d;
  src_state_t  [DEPTH-1:0][SRCS-1:0] src_d;
  entry_mask_t [DEPTH-1:0]           older_d;

  logic        [DEPTH-1:0]           kill;

  // cancels found on each resident source this cycle, by any cancel and by the load cancel alone
  logic        [DEPTH-1:0][SRCS-1:0] src_cancel;
  logic        [DEPTH-1:0][SRCS-1:0] src_reads;

  // write banks: even entries and odd entries
  localparam int Banks = 2;
  logic                                     swap_q;
  uop_t        [QUEUE_WRITES-1:0]           port_uop;
  logic        [QUEUE_WRITES-1:0]           port_kill;
  src_state_t  [QUEUE_WRITES-1:0][SRCS-1:0] port_src;
  logic        [       Banks-1:0]           bank_valid;
  uop_t        [       Banks-1:0]           bank_uop;
  logic        [       Banks-1:0]           bank_kill;
  logic        [       Banks-1:0]           bank_younger;
  entry_mask_t [       Banks-1:0]           bank_onehot;
  src_state_t  [       Banks-1:0][SRCS-1:0] bank_src;

  // fields the pipe never reads are dropped so their flops go away
  localparam int PcHashLow = 2;
  localparam int PcHashHigh = 9;

  // A std reads only its data source, so the st queue keeps it in the first source's place
  // and every st entry has one source to wake.
  function automatic uop_t fold(uop_t u);
    uop_t t;
    t = u;
    if (PIPE == PIPE_ST && u.part == UOP_STD) begin
      t.psrc1       = u.psrc2;
      t.psrc1_valid = u.psrc2_valid;
      t.psrc1_fp    = u.psrc2_fp;
      t.psrc1_ready = u.psrc2_ready;
    end
    if (PIPE == PIPE_ST) begin
      t.psrc2       = '0;
      t.psrc2_valid = 1'b0;
      t.psrc2_fp    = 1'b0;
      t.psrc2_ready = 1'b1;
    end
    return t;
  endfunction

  function automatic uop_t widen(uop_t u);
    uop_t t;
    t = u;
    if (PIPE == PIPE_LD || PIPE == PIPE_ST) t.f.imm = {{20{u.f.imm[11]}}, u.f.imm[11:0]};
    if (PIPE == PIPE_ST && u.part == UOP_STD) begin
      t.psrc2       = u.psrc1;
      t.psrc2_valid = u.psrc1_valid;
      t.psrc2_fp    = u.psrc1_fp;
      t.psrc1       = '0;
      t.psrc1_valid = 1'b0;
      t.psrc1_fp    = 1'b0;
    end
    return t;
  endfunction

  function automatic uop_t trim(uop_t u);
    uop_t t;
    t = u;
    if (PIPE != PIPE_ALUBR) begin
      t.pred = '0;
      t.f.br_cond = BR_EQ;
      t.f.br_offset = '0;
      t.f.csr_addr = '0;
      t.brtag_valid = 1'b0;
      t.brtag = '0;
      t.f.rvc = 1'b0;
      t.f.rvc2 = 1'b0;
      t.f.fuse = FUSE_NONE;
    end
    if (PIPE != PIPE_ALUBR && PIPE != PIPE_ALU0 && PIPE != PIPE_ALU1 &&
        PIPE != PIPE_LD && PIPE != PIPE_ST) begin
      t.pc = '0;
    end
    // alu-br keeps the queue ids, which a mispredict hands to the lsu
    if (PIPE != PIPE_LD && PIPE != PIPE_ST && PIPE != PIPE_ALUBR) begin
      t.lq = '0;
      t.sq = '0;
    end
    if (PIPE != PIPE_LD && PIPE != PIPE_ST) begin
      t.f.mem_size = SIZE_B;
      t.f.mem_unsigned = 1'b0;
    end
    if (PIPE != PIPE_FP0 && PIPE != PIPE_FP1 && PIPE != PIPE_MULDIV) begin
      t.f.fp_fmt = FMT_S;
      t.f.rm = '0;
    end

    // memory micro-ops carry a 12-bit offset, widened again on the way out;
    // the load pipe reads only the pc bits of its prefetch hash, and stores
    // need neither the pc nor a load queue id
    if (PIPE == PIPE_LD || PIPE == PIPE_ST) t.f.imm = {20'd0, u.f.imm[11:0]};
    if (PIPE == PIPE_LD) begin
      t.pc = '0;
      t.pc.addr[PcHashHigh:PcHashLow] = u.pc.addr[PcHashHigh:PcHashLow];
    end
    if (PIPE == PIPE_ST) begin
      t.pc = '0;
      t.lq = '0;
      t.f.mem_unsigned = 1'b0;
    end
    if (PIPE == PIPE_ALUBR) t.pred.ftq = '0;
    if (PIPE == PIPE_FP0 || PIPE == PIPE_FP1 || PIPE == PIPE_MULDIV) begin
      t.f.imm = {29'd0, u.f.imm[2:0]};
    end
    if (PIPE != PIPE_FP0) begin
      t.psrc3 = '0;
      t.psrc3_valid = 1'b0;
      t.psrc3_ready = 1'b1;
    end
    if (PIPE != PIPE_ST) t.part = UOP_MAIN;

    // only the st queue holds sources of both files, so the others compare
    // their sources with the wakes of one file alone
    if (PIPE == PIPE_FP0 || PIPE == PIPE_FP1) begin
      t.psrc1_fp = 1'b1;
      t.psrc2_fp = 1'b1;
    end else if (PIPE != PIPE_ST) begin
      t.psrc1_fp = 1'b0;
      t.psrc2_fp = 1'b0;
    end
    t.pipe = PIPE;
    t.f.serialize = 1'b0;
    t.f.zero_idiom = 1'b0;
    // readiness lives in the source state once an entry is written
    t.psrc1_ready = 1'b1;
    t.psrc2_ready = 1'b1;
    t.psrc3_ready = 1'b1;
    return t;
  endfunction

  function automatic logic src_needed(uop_t u, int s);
    if (PIPE == PIPE_ST) return s == 0 && u.psrc1_valid;
    return lane_reads(lane_of(PIPE, u.part), u, s);
  endfunction

  // kills
  brmask_t kill_mask;
  assign kill_mask = (branch.valid && branch.mispredict) ? brmask_t'(1) << branch.tag : '0;

  // A micro-op written in the cycle of a mispredict is killed by its own branch mask. The free
  // slot it lands in still holds the mask of its last occupant.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      kill[i] = valid_q[i] && (flush.valid || |(uop_q[i].brmask & kill_mask));
    end
    for (int p = 0; p < QUEUE_WRITES; p++) begin
      port_kill[p] = flush.valid || |(port_uop[p].brmask & kill_mask);
    end
  end

  // Port 0 writes bank 0 and port 1 bank 1, or the reverse when swap_q is set. The swap is
  // chosen a cycle ahead, so a lone write goes to the bank with more free entries. Each port's
  // kill and source state are found before the swap, which keeps it off the late write path.
  always_comb begin
    for (int p = 0; p < QUEUE_WRITES; p++) port_uop[p] = fold(write_uop[p]);
    for (int b = 0; b < Banks; b++) begin
      logic found;
      bank_valid[b] = write_valid[b^int'(swap_q)];
      bank_uop[b] = port_uop[b^int'(swap_q)];
      bank_kill[b] = port_kill[b^int'(swap_q)];
      bank_src[b] = port_src[b^int'(swap_q)];
      bank_younger[b] = (b ^ int'(swap_q)) == 1;
      bank_onehot[b] = '0;
      found = 1'b0;
      for (int i = b; i < DEPTH; i += Banks) begin
        if (!valid_q[i] && !found) begin
          bank_onehot[b][i] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  // source state
  function automatic src_state_t wake_src(src_state_t current, preg_t preg, logic is_fp,
                                          logic [1:0] age, wake_t [QUEUE_INT_WAKES-1:0] iw,
                                          wake_t [FP_WAKES-1:0] fw);
    src_state_t next;
    next = current;
    if (is_fp) begin
      for (int w = 0; w < FP_WAKES; w++) begin
        if (fw[w].valid && fw[w].pdst == preg) next = '{ready: 1'b1, age: age, port: fw[w].port};
      end
    end else begin
      for (int w = 0; w < QUEUE_INT_WAKES; w++) begin
        if (iw[w].valid && iw[w].pdst == preg) next = '{ready: 1'b1, age: age, port: iw[w].port};
      end
    end
    return next;
  endfunction

  // A single-cycle micro-op dropped in RF1 woke its dependents in the cycle
  // before, on its own lane's port, so a source it woke is found by its port
  // and age without comparing register numbers. That age is AGE_EX in a
  // resident entry and AGE_RF2 in one being written.
  function automatic logic cancelled(src_state_t current, logic [1:0] woken_age, preg_t preg,
                                     logic is_fp, cancel_t [INT_CANCELS-1:0] ic, cancel_t fc);
    logic hit;
    if (is_fp) begin
      hit = fc.valid && fc.pdst == preg;
    end else begin
      hit = ic[0].valid && ic[0].pdst == preg;
      for (int c = 1; c < INT_CANCELS; c++) begin
        hit |= ic[c].valid && current.ready && current.age == woken_age &&
            current.port == PORT_W'(c - 1);
      end
    end
    return hit;
  endfunction

  // Source state of a new entry. The register number and the ready bit from dispatch arrive
  // late, so the match bits are formed first and everything after them is two or three gates:
  // a cancel wins over the ready bit and over both wakeups.
  function automatic logic [PORT_W-1:0] hit_port(logic [QUEUE_INT_WAKES-1:0] hit,
                                                 wake_t [QUEUE_INT_WAKES-1:0] iw);
    logic [PORT_W-1:0] port;
    port = '0;
    for (int w = 0; w < QUEUE_INT_WAKES; w++) begin
      if (hit[w] && !(|(hit >> (w + 1)))) port = iw[w].port;
    end
    return port;
  endfunction

  function automatic logic [PORT_W-1:0] fp_hit_port(logic [FP_WAKES-1:0] hit,
                                                    wake_t [FP_WAKES-1:0] fw);
    logic [PORT_W-1:0] port;
    port = '0;
    for (int w = 0; w < FP_WAKES; w++) begin
      if (hit[w] && !(|(hit >> (w + 1)))) port = fw[w].port;
    end
    return port;
  endfunction

  function automatic src_state_t new_src(preg_t preg, logic is_fp, logic ready_in,
                                         wake_t [QUEUE_INT_WAKES-1:0] iw,
                                         wake_t [FP_WAKES-1:0] fw,
                                         wake_t [QUEUE_INT_WAKES-1:0] iw_last,
                                         wake_t [FP_WAKES-1:0] fw_last,
                                         cancel_t [INT_CANCELS-1:0] ic, cancel_t fc);
    logic [QUEUE_INT_WAKES-1:0] int_now;
    logic [QUEUE_INT_WAKES-1:0] int_last;
    logic [FP_WAKES-1:0] fp_now;
    logic [FP_WAKES-1:0] fp_last;
    logic [PORT_W-1:0] int_last_port;
    logic now_any;
    logic last_any;
    logic dropped;
    src_state_t st;
    for (int w = 0; w < QUEUE_INT_WAKES; w++) begin
      int_now[w]  = !is_fp && iw[w].valid && iw[w].pdst == preg;
      int_last[w] = !is_fp && iw_last[w].valid && iw_last[w].pdst == preg;
    end
    for (int w = 0; w < FP_WAKES; w++) begin
      fp_now[w]  = is_fp && fw[w].valid && fw[w].pdst == preg;
      fp_last[w] = is_fp && fw_last[w].valid && fw_last[w].pdst == preg;
    end
    int_last_port = hit_port(int_last, iw_last);
    now_any = |int_now || |fp_now;
    last_any = |int_last || |fp_last;

    dropped = is_fp ? fc.valid && fc.pdst == preg : ic[0].valid && ic[0].pdst == preg;
    for (int c = 1; c < INT_CANCELS; c++) begin
      dropped |= ic[c].valid && |int_last && int_last_port == PORT_W'(c - 1);
    end

    st.ready = !dropped && (now_any || last_any || ready_in || (!is_fp && preg == '0));
    if (now_any) begin
      st.age  = AGE_EX;
      st.port = is_fp ? fp_hit_port(fp_now, fw) : hit_port(int_now, iw);
    end else if (last_any) begin
      st.age  = AGE_RF2;
      st.port = is_fp ? fp_hit_port(fp_last, fw_last) : int_last_port;
    end else begin
      st.age  = AGE_FILE;
      st.port = '0;
    end
    return st;
  endfunction

  always_comb begin
    for (int p = 0; p < QUEUE_WRITES; p++) begin
      uop_t u;
      u = trim(port_uop[p]);
      for (int s = 0; s < SRCS; s++) begin
        logic ready_in;
        case (s)
          0: ready_in = port_uop[p].psrc1_ready;
          1: ready_in = port_uop[p].psrc2_ready;
          default: ready_in = port_uop[p].psrc3_ready;
        endcase
        port_src[p][s] = '{ready: 1'b1, age: AGE_FILE, port: '0};
        if (src_needed(u, s)) begin
          port_src[p][s] = new_src(src_preg(u, s), src_fp(u, s), ready_in, int_wake, fp_wake,
                                   int_wake_last, fp_wake_last, int_cancel, fp_cancel);
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int s = 0; s < SRCS; s++) begin
        preg_t preg;
        logic is_fp;
        preg = src_preg(uop_q[i], s);
        is_fp = src_fp(uop_q[i], s);
        src_reads[i][s] = src_needed(uop_q[i], s) && (is_fp || preg != '0);
        src_cancel[i][s] = cancelled(src_q[i][s], AGE_EX, preg, is_fp, int_cancel, fp_cancel);
      end
    end
  end

  always_comb begin
    valid_d  = valid_q;
    issued_d = issued_q;
    uop_d    = uop_q;
    src_d    = src_q;
    older_d  = older_q;

    // resident entries
    for (int i = 0; i < DEPTH; i++) begin
      uop_d[i].brmask = clear_tag(uop_q[i].brmask, branch.valid, branch.tag);
      for (int s = 0; s < SRCS; s++) begin
        src_state_t st;
        preg_t preg;
        logic is_fp;
        st = src_q[i][s];
        preg = src_preg(uop_q[i], s);
        is_fp = src_fp(uop_q[i], s);
        if (st.ready && st.age != AGE_FILE) st.age = st.age + 2'd1;
        if (src_needed(uop_q[i], s)) begin
          st = wake_src(st, preg, is_fp, AGE_EX, int_wake, fp_wake);
          if (src_cancel[i][s]) st.ready = 1'b0;
        end
        src_d[i][s] = st;
      end
    end

    // selected entries stay until they leave RF2
    for (int l = 0; l < SELECTS; l++) begin
      if (select_valid[l]) issued_d[select_index[l][IndexW-1:0]] = 1'b1;
      if (rearm_valid[l]) issued_d[rearm_index[l][IndexW-1:0]] = 1'b0;
      if (retry_valid[l]) issued_d[retry_index[l][IndexW-1:0]] = 1'b0;
      if (release_valid[l] && !release_hold[l]) valid_d[release_index[l][IndexW-1:0]] = 1'b0;
    end

    // New entries, which are younger than every entry that stays. The state of each bank's next
    // free entry is written whether or not a micro-op arrives, which keeps the late write valids
    // off these registers. A free entry's state is never read.
    for (int i = 0; i < DEPTH; i++) begin
      if (entry_take[i]) begin
        for (int j = 0; j < DEPTH; j++) older_d[j][i] = 1'b0;
      end
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (entry_write[i]) valid_d[i] = !bank_kill[i%Banks];
      if (entry_take[i]) begin
        issued_d[i] = 1'b0;
        uop_d[i].brmask = clear_tag(bank_uop[i%Banks].brmask, branch.valid, branch.tag);
        older_d[i] = valid_q | (bank_younger[i%Banks] ? bank_onehot[(i+1)%Banks] : '0);
        src_d[i] = bank_src[i%Banks];
      end
    end

    for (int i = 0; i < DEPTH; i++) begin
      if (kill[i]) valid_d[i] = 1'b0;
    end
  end

  // readiness
  logic [DEPTH-1:0] operands_ready;
  logic [DEPTH-1:0] base_ready;
  logic [DEPTH-1:0] slot_ready;
  logic [DEPTH-1:0] needs_int_long;
  logic [DEPTH-1:0] needs_fp_long;
  logic [SELECTS-1:0][DEPTH-1:0] request;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      uop_t u;
      logic [NUM_INT_WB-1:0] int_ports;
      logic int_dest;
      u = uop_q[i];
      int_ports = (PIPE == PIPE_MULDIV && u.f.fu == FU_I2F) ? '0 : INT_EX_PORTS;
      operands_ready[i] = 1'b1;
      for (int s = 0; s < SRCS; s++) begin
        if (src_needed(u, s)) begin
          logic early_ok;
          logic [PORT_W-1:0] port;
          port = src_q[i][s].port;
          if (src_fp(u, s)) early_ok = port < PORT_W'(NUM_FP_WB) && FP_EX_PORTS[port[1:0]];
          else early_ok = port < PORT_W'(NUM_INT_WB) && int_ports[port];
          if (!src_q[i][s].ready || (src_q[i][s].age == AGE_EX && !early_ok)) begin
            operands_ready[i] = 1'b0;
          end
        end
      end
      base_ready[i] = valid_q[i] && !issued_q[i] && operands_ready[i];

      int_dest = u.pdst_valid && !u.pdst_fp;
      needs_int_long[i] = 1'b0;
      needs_fp_long[i] = 1'b0;
      slot_ready[i] = 1'b1;
      case (PIPE)
        PIPE_ALUBR: slot_ready[i] = !is_head_op(u) || (head_valid && head == u.rob);
        PIPE_MULDIV: begin
          needs_int_long[i] = u.f.fu == FU_MUL;
          needs_fp_long[i]  = u.f.fu == FU_I2F;
          if (u.f.fu == FU_DIV) slot_ready[i] = divide_ok;
          else if (u.f.fu == FU_MUL) slot_ready[i] = int_long_ok;
          else slot_ready[i] = fp_long_ok;
        end
        PIPE_FP1: begin
          if (u.f.fu == FU_FDIV) begin
            slot_ready[i] = divide_ok;
          end else if (fp1_short(u)) begin
            slot_ready[i] = int_dest ? int_short_ok : fp_short_ok;
          end else begin
            needs_int_long[i] = int_dest;
            needs_fp_long[i] = !int_dest;
            slot_ready[i] = int_dest ? int_long_ok : fp_long_ok;
          end
        end
        default: ;
      endcase
    end

    want_int_long = |(base_ready & needs_int_long);
    want_fp_long  = |(base_ready & needs_fp_long);

    for (int l = 0; l < SELECTS; l++) begin
      for (int i = 0; i < DEPTH; i++) begin
        request[l][i] = base_ready[i] && slot_ready[i] && !select_block[l];
        if (PIPE == PIPE_ST) request[l][i] &= (uop_q[i].part == UOP_STD) == (l == 1);
      end
    end
  end

  // alu-br ranks the rob head and passed-over entries, then branches, then the rest
  localparam int PassW = 3;
  localparam logic [PassW-1:0] PassLimit = PassW'(4);
  logic [DEPTH-1:0][PassW-1:0] passed_q;
  logic [DEPTH-1:0][PassW-1:0] passed_d;
  logic [DEPTH-1:0] urgent;
  logic [DEPTH-1:0] branch_op;
  logic [SELECTS-1:0][DEPTH-1:0] ranked;
  logic branch_first;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      branch_op[i] = uop_q[i].f.fu == FU_BRANCH;
      urgent[i] = (head_valid && head == uop_q[i].rob) || passed_q[i] == PassLimit;
    end
    branch_first = 1'b0;
    ranked = request;
    if (PIPE == PIPE_ALUBR) begin
      if (|(request[0] & urgent)) begin
        ranked[0] = request[0] & urgent;
      end else if (|(request[0] & branch_op)) begin
        ranked[0] = request[0] & branch_op;
        branch_first = 1'b1;
      end
    end

    for (int i = 0; i < DEPTH; i++) begin
      passed_d[i] = passed_q[i];
      if (entry_take[i]) begin
        passed_d[i] = '0;
      end else if (branch_first && request[0][i] && !branch_op[i]) begin
        passed_d[i] = passed_q[i] + PassW'(1);
      end
      if (PIPE != PIPE_ALUBR) passed_d[i] = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) passed_q <= '0;
    else passed_q <= passed_d;
  end

  // Oldest ready first within the rank. The wakeup of a single-cycle micro-op is taken from
  // the one-hot choice, which keeps the index and its fanout off the wakeup loop.
  always_comb begin
    for (int l = 0; l < SELECTS; l++) begin
      entry_mask_t chosen;
      select_valid[l] = 1'b0;
      select_index[l] = '0;
      select_wake[l] = 1'b0;
      select_pdst[l] = '0;
      for (int i = 0; i < DEPTH; i++) begin
        chosen[i] = ranked[l][i] && !(|(ranked[l] & older_q[i]));
        if (chosen[i]) begin
          select_valid[l] = 1'b1;
          select_index[l] = QUEUE_INDEX_W'(i);
        end
        select_wake[l] |= chosen[i] && uop_q[i].pdst_valid && !uop_q[i].pdst_fp &&
            uop_q[i].f.fu != FU_CSR;
        select_pdst[l] |= chosen[i] ? uop_q[i].pdst : '0;
      end
    end
  end

  // the chosen entry, and the entries of the micro-ops in RF1 and RF2
  always_comb begin
    for (int l = 0; l < SELECTS; l++) begin
      select_uop[l]  = widen(trim(uop_q[select_index[l][IndexW-1:0]]));
      select_kill[l] = kill[select_index[l][IndexW-1:0]];
      for (int s = 0; s < SRCS; s++) begin
        int held;
        held = (PIPE == PIPE_ST) ? 0 : s;
        select_age[l][s] = src_q[select_index[l][IndexW-1:0]][held].age;
        select_port[l][s] = src_q[select_index[l][IndexW-1:0]][held].port;
        select_cancel[l][s] = src_cancel[select_index[l][IndexW-1:0]][held];
        select_reads[l][s] = src_reads[select_index[l][IndexW-1:0]][held];
        if (PIPE == PIPE_ST && s != l) select_reads[l][s] = 1'b0;
      end
    end
  end

  // The load cancel, which RF1 reads without waiting for the lane cancels, is compared with the
  // sources of the entry read by check_index, so the late cancel meets no select.
  always_comb begin
    for (int l = 0; l < SELECTS; l++) begin
      uop_t checked;
      checked        = uop_q[check_index[l][IndexW-1:0]];
      check_uop[l]   = widen(trim(checked));
      payload_uop[l] = widen(trim(uop_q[payload_index[l][IndexW-1:0]]));
      for (int s = 0; s < SRCS; s++) begin
        int held;
        preg_t preg;
        held = (PIPE == PIPE_ST) ? 0 : s;
        preg = src_preg(checked, held);
        check_load_cancel[l][s] = src_fp(checked, held) ?
            fp_cancel.valid && fp_cancel.pdst == preg :
            load_cancel.valid && load_cancel.pdst == preg;
      end
    end
  end

  // Occupancy. The free entries that stay are counted first, with every release taken, and
  // results are worked out for each pair of bank writes and each set of withdrawn releases. The
  // write valids and then the release holds, which come last, pick one of them. Two writes need
  // a free entry in each bank, so free counts one entry alone when a bank is full.
  localparam int WriteCases = 1 << Banks;
  localparam int HoldCases = 1 << SELECTS;
  logic [CountW-1:0] count_d;
  logic [CountW-1:0] free_d;
  logic              swap_d;
  always_comb begin
    entry_mask_t                                       staying;
    logic [SELECTS-1:0][Banks-1:0]                     kept;
    logic [Banks-1:0][CountW-1:0]                      stay_free;
    logic [Banks-1:0]                                  bank_open;
    logic [Banks-1:0]                                  bank_write;
    logic [HoldCases-1:0][WriteCases-1:0][CountW-1:0] case_count;
    logic [HoldCases-1:0][WriteCases-1:0][CountW-1:0] case_free;
    logic [HoldCases-1:0][WriteCases-1:0]             case_swap;
    logic [HoldCases-1:0][CountW-1:0]                  hold_count;
    logic [HoldCases-1:0][CountW-1:0]                  hold_free;
    logic [HoldCases-1:0]                              hold_swap;

    staying = valid_q & ~kill;
    kept = '0;
    for (int l = 0; l < SELECTS; l++) begin
      if (release_valid[l]) begin
        kept[l][int'(release_index[l][IndexW-1:0]) % Banks] = staying[release_index[l][IndexW-1:0]];
      end
    end
    for (int l = 0; l < SELECTS; l++) begin
      if (release_valid[l]) staying[release_index[l][IndexW-1:0]] = 1'b0;
    end
    stay_free = '0;
    for (int i = 0; i < DEPTH; i++) stay_free[i%Banks] += CountW'(!staying[i]);
    for (int b = 0; b < Banks; b++) bank_open[b] = |bank_onehot[b];

    for (int h = 0; h < HoldCases; h++) begin
      logic [Banks-1:0][CountW-1:0] held_free;
      logic [CountW-1:0]            held_total;
      held_free = stay_free;
      for (int l = 0; l < SELECTS; l++) begin
        for (int b = 0; b < Banks; b++) begin
          held_free[b] -= CountW'(h[l] && kept[l][b]);
        end
      end
      held_total = held_free[0] + held_free[1];

      for (int c = 0; c < WriteCases; c++) begin
        logic [Banks-1:0] writes;
        logic [Banks-1:0] taken;
        logic [Banks-1:0] full;
        writes = Banks'(c);
        taken  = writes & bank_open;
        for (int b = 0; b < Banks; b++) begin
          full[b] = held_free[b] == '0 || (held_free[b] == CountW'(1) && taken[b]);
        end
        case_count[h][c] = CountW'(DEPTH) - held_total + CountW'(writes[0]) + CountW'(writes[1]);
        case_free[h][c] = held_total - CountW'(writes[0]) - CountW'(writes[1]);
        if (|full) case_free[h][c] = CountW'(case_free[h][c] != '0);
        case_swap[h][c] = held_free[1] + CountW'(taken[0]) > held_free[0] + CountW'(taken[1]);
      end
    end

    for (int b = 0; b < Banks; b++) bank_write[b] = bank_valid[b] && !bank_kill[b];
    for (int h = 0; h < HoldCases; h++) begin
      hold_count[h] = case_count[h][bank_write];
      hold_free[h]  = case_free[h][bank_write];
      hold_swap[h]  = case_swap[h][bank_write];
    end
    count_d = hold_count[release_hold];
    free_d  = hold_free[release_hold];
    swap_d  = hold_swap[release_hold];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= '0;
      issued_q <= '0;
      used     <= '0;
      free     <= CountW'(DEPTH);
      swap_q   <= 1'b0;
    end else begin
      valid_q  <= valid_d;
      issued_q <= issued_d;
      used     <= count_d;
      free     <= free_d;
      swap_q   <= swap_d;
    end
  end

  always_ff @(posedge clk) begin
    src_q   <= src_d;
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) older_upper_q[i][j] <= (j > i) ? older_d[i][j] : 1'b0;
    end
    for (int i = 0; i < DEPTH; i++) brmask_q[i] <= uop_d[i].brmask;
  end

  // Only the age bits above the diagonal are stored. Of two live entries exactly one is the
  // older, so each bit below the diagonal is the inverse of its mirror, and a free entry's
  // bits are never read.
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      for (int j = 0; j < DEPTH; j++) begin
        if (j > i) older_q[i][j] = older_upper_q[i][j];
        else if (j < i) older_q[i][j] = !older_upper_q[j][i];
        else older_q[i][j] = 1'b0;
      end
    end
  end

  // the payload changes only when an entry is written, so each entry is clocked only then
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_take[i] = bank_onehot[i%Banks][i];
      entry_write[i] = bank_valid[i%Banks] && entry_take[i];
      entry_data[i] = trim(bank_uop[i%Banks]);
      uop_q[i] = payload_q[i];
      uop_q[i].brmask = brmask_q[i];
    end
  end

  for (genvar i = 0; i < DEPTH; i++) begin : g_payload
    logic entry_clk;
    dgf_clock_gate u_gate (
        .clk        (clk),
        .enable     (entry_write[i]),
        .test_enable(1'b0),
        .gated_clk  (entry_clk)
    );
    uop_t payload;
    always_ff @(posedge entry_clk) payload <= entry_data[i];
    assign payload_q[i] = payload;
  end

endmodule
