module tb_decode;
  import dgf_pkg::*;
  import tb_decode_ref::*;

  localparam int Cycles = 40000;
  localparam logic [47:0] RegionBase = 48'h0000_8000_0000;
  localparam int RegionHalfwords = 8192;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  dgf_packet_if packet ();
  dgf_predict_if predict ();
  dgf_macro_if macro ();
  dgf_branch_if branch ();
  dgf_flush_if flush ();
  dgf_csr_if csr ();

  dgf_decode dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .packet (packet.decode),
      .predict(predict.decode),
      .macro  (macro.source),
      .branch (branch.sink),
      .flush  (flush.sink),
      .csr    (csr.sink)
  );

  int errors = 0;
  int checked_ops = 0;
  int checked_fused[5];
  int checked_faults = 0;
  int checked_straddle_faults = 0;
  int checked_redirects = 0;
  int checked_records = 0;
  int checked_rvc = 0;
  int checked_straddles = 0;
  int checked_illegal = 0;
  int checked_zero = 0;
  int split_by_fault[5];

  task automatic fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // memory, generated as fetch first touches it
  bit [15:0] memory[bit [46:0]];

  function automatic bit [15:0] read_half(bit [47:0] address);
    if (!memory.exists(address[47:1])) return 16'h0001;
    return memory[address[47:1]];
  endfunction

  function automatic bit [4:0] any_reg();
    return 5'($urandom_range(0, 31));
  endfunction

  function automatic bit [4:0] small_reg();
    return 5'($urandom_range(8, 15));
  endfunction

  // one random instruction, sometimes a fusable pair
  function automatic void random_insn(output bit [31:0] words[$]);
    int kind;
    bit [4:0] rd, rs1, rs2;
    bit [31:0] word;
    words.delete();
    kind = $urandom_range(0, 99);
    rd   = any_reg();
    rs1  = any_reg();
    rs2  = any_reg();
    if (kind < 30) begin
      // compressed, mostly legal
      word = $urandom();
      if (word[1:0] == 2'b11) word[1:0] = 2'($urandom_range(0, 2));
      if ($urandom_range(0, 3) == 0) word[15:13] = 3'b100;
      if ($urandom_range(0, 5) == 0) word[15:13] = 3'b000;
      words.push_back({16'b0, word[15:0]});
    end else if (kind < 40) begin
      // fusable pairs
      case ($urandom_range(
          0, 3
      ))
        0: begin
          words.push_back({($urandom_range(0, 3) == 0) ? 20'h80000 : 20'($urandom()), rd, 7'h37});
          words.push_back({12'($urandom()), rd, 3'd0, rd, 7'h13});
        end
        1: begin
          words.push_back(
              {
              ($urandom_range(0, 7) == 0) ? 20'h80000 : 20'($urandom_range(0, 3)) - 20'd1, rd, 7'h17
              });
          words.push_back({12'($urandom()), rd, 3'd0, rd, 7'h67});
        end
        2: begin
          words.push_back({6'd0, 6'($urandom_range(0, 5)), rs1, 3'd1, rd, 7'h13});
          if ($urandom_range(0, 1)) words.push_back({7'd0, rs2, rd, 3'd0, rd, 7'h33});
          else words.push_back({7'd0, rd, rs2, 3'd0, rd, 7'h33});
        end
        default: begin
          if ($urandom_range(0, 1))
            words.push_back({7'd0, rs2, rs1, 3'($urandom_range(2, 3)), rd, 7'h33});
          else words.push_back({12'($urandom()), rs1, 3'($urandom_range(2, 3)), rd, 7'h13});
          if ($urandom_range(0, 3) == 0) begin
            rd = small_reg();
            words[0][11:7] = rd;
            words.push_back(
                {16'b0, 2'b11, 1'($urandom()), 3'($urandom()), rd[2:0], 5'($urandom()), 2'b01});
          end else if ($urandom_range(0, 1)) begin
            words.push_back(
                {7'($urandom()), 5'd0, rd, 3'($urandom_range(0, 1)), 5'($urandom()), 7'h63});
          end else begin
            words.push_back(
                {7'($urandom()), rd, 5'd0, 3'($urandom_range(0, 1)), 5'($urandom()), 7'h63});
          end
        end
      endcase
    end else if (kind < 48) begin
      // control transfers with short reach
      case ($urandom_range(
          0, 2
      ))
        0:
        words.push_back({
                        1'($urandom_range(0, 1)),
                        10'($urandom_range(0, 200)),
                        1'b0,
                        8'($urandom_range(0, 1) ? 8'hff : 8'h00),
                        5'($urandom_range(0, 5)),
                        7'h6f
                        });
        1: words.push_back({12'($urandom()), rs1, 3'd0, 5'($urandom_range(0, 5)), 7'h67});
        default:
        words.push_back({7'($urandom()), rs2, rs1, 3'($urandom_range(0, 7)), 5'($urandom()), 7'h63
                        });
      endcase
    end else if (kind < 52) begin
      // zero idioms
      case ($urandom_range(
          0, 2
      ))
        0: words.push_back({12'd0, 5'd0, 3'd0, rd, 7'h13});
        1:
        words.push_back({
                        ($urandom_range(0, 1) ? 7'h20 : 7'h00),
                        rs1,
                        rs1,
                        ($urandom_range(0, 1) ? 3'd4 : 3'd0),
                        rd,
                        7'h33
                        });
        default:
        words.push_back({
                        7'($urandom_range(0, 1) ? 7'h20 : 7'h00),
                        5'd0,
                        5'd0,
                        3'($urandom_range(0, 7)),
                        rd,
                        7'h33
                        });
      endcase
    end else if (kind < 57) begin
      // system, csr and atomics
      case ($urandom_range(
          0, 5
      ))
        0: words.push_back(32'h0000_0073 | (32'($urandom_range(0, 1)) << 20));
        1: words.push_back($urandom_range(0, 1) ? 32'h3020_0073 : 32'h1020_0073);
        2: words.push_back({7'h09, rs2, rs1, 3'd0, 5'($urandom_range(0, 1)), 7'h73});
        3: words.push_back({12'($urandom()), rs1, 3'($urandom_range(0, 7)), rd, 7'h73});
        4:
        words.push_back(
            {5'($urandom()), 2'($urandom()), rs2, rs1, 3'($urandom_range(1, 3)), rd, 7'h2f});
        default:
        words.push_back({4'($urandom()), 8'($urandom()), rs1, 3'($urandom_range(0, 2)), rd, 7'h0f});
      endcase
    end else if (kind < 67) begin
      // floating point
      word = $urandom();
      case ($urandom_range(
          0, 3
      ))
        0: word[6:0] = 7'h53;
        1: word[6:0] = 7'h43 | (7'($urandom_range(0, 3)) << 2);
        2: word[6:0] = $urandom_range(0, 1) ? 7'h07 : 7'h27;
        default: begin
          word[6:0]   = 7'h53;
          word[31:27] = $urandom_range(0, 1) ? 5'h18 : 5'h1a;
          word[24:22] = 0;
        end
      endcase
      if ($urandom_range(0, 3) != 0) word[26] = 0;
      if ($urandom_range(0, 3) != 0) word[14:12] = 3'($urandom_range(0, 4));
      words.push_back(word);
    end else if (kind < 95) begin
      // integer formats
      word = $urandom();
      case ($urandom_range(
          0, 7
      ))
        0: word[6:0] = 7'h13;
        1: word[6:0] = 7'h1b;
        2: word[6:0] = 7'h33;
        3: word[6:0] = 7'h3b;
        4: word[6:0] = 7'h03;
        5: word[6:0] = 7'h23;
        6: word[6:0] = 7'h37;
        default: word[6:0] = 7'h17;
      endcase
      if ($urandom_range(0, 1)) word[31:25] = 7'($urandom_range(0, 1) ? 7'h00 : 7'h20);
      if ($urandom_range(0, 4) == 0) word[31:25] = 7'h01;
      words.push_back(word);
    end else begin
      word = $urandom();
      word[1:0] = 2'b11;
      words.push_back(word);
    end
  endfunction

  bit generated  [bit [46:0]];
  bit pair_starts[bit [46:0]];

  // a pair whose second half lies in the block at pc
  function automatic bit pair_reaches(bit [47:0] pc);
    for (int h = 1; h <= 3; h++) begin
      if (pair_starts.exists(pc[47:1] - h)) return 1;
    end
    return 0;
  endfunction

  // fill a block from a halfword onwards with whole instructions
  function automatic void fill_block(bit [47:0] pc);
    bit [47:0] address;
    bit [47:0] block_end;
    bit [31:0] words[$];
    address   = pc;
    block_end = {pc[47:5], 5'b0} + 32;
    while (address < block_end) begin
      if (generated.exists(address[47:1])) begin
        address += 2;
        continue;
      end
      random_insn(words);
      if (words.size() == 2) pair_starts[address[47:1]] = 1;
      foreach (words[w]) begin
        if (words[w][1:0] == 2'b11 && !generated.exists(address[47:1] + 1)) begin
          memory[address[47:1]] = words[w][15:0];
          memory[address[47:1]+1] = words[w][31:16];
          generated[address[47:1]] = 1;
          generated[address[47:1]+1] = 1;
          address += 4;
        end else if (!generated.exists(address[47:1])) begin
          memory[address[47:1]] = (words[w][1:0] == 2'b11) ? 16'h4501 : words[w][15:0];
          generated[address[47:1]] = 1;
          address += 2;
        end
        if (generated.exists(address[47:1])) break;
      end
    end
  endfunction

  function automatic bit [47:0] random_pc();
    return RegionBase + 48'({$urandom_range(0, RegionHalfwords - 1), 1'b0});
  endfunction

  // blocks as fetch sent them
  typedef struct {
    int         epoch;
    bit [47:0]  pc;
    ftq_idx_t   ftq;
    bit         taken;
    bit [3:0]   exit;
    bit [47:0]  target;
    bit         fault;
    exc_cause_e cause;
  } block_t;

  block_t sent[$];
  block_t by_ftq[FTQ_DEPTH];

  // fetch model
  int epoch = 0;
  bit [47:0] fetch_pc;
  ftq_idx_t fetch_ftq;
  bit no_prediction;
  int fault_percent = 2;
  int predict_percent = 10;

  // first control transfer from a halfword, for well-placed predictions
  function automatic bit find_control(bit [47:0] pc, output bit [3:0] exit,
                                      output bit [47:0] target);
    bit [47:0] address;
    bit [31:0] raw;
    bit [31:0] insn;
    bit ok;
    ref_op_t r;
    address = pc;
    while (address[4:1] != 4'd15 || address == pc) begin
      raw = {read_half(address + 2), read_half(address)};
      if (raw[1:0] != 2'b11) insn = expand(raw[15:0], ok);
      else insn = raw;
      r = decode(insn, 2'b11, 3'b000, PRIV_M);
      if (raw[1:0] == 2'b11 && address[4:1] == 4'd15) return 0;
      if (r.legal && (r.jal || r.cond_branch || r.jalr)) begin
        exit = (raw[1:0] == 2'b11) ? address[4:1] + 4'd1 : address[4:1];
        if (r.jal || r.cond_branch) target = address + {{27{r.br_offset[20]}}, r.br_offset};
        else target = random_pc();
        return 1;
      end
      address += (raw[1:0] == 2'b11) ? 4 : 2;
      if (address[4:0] == 0) return 0;
    end
    return 0;
  endfunction

  task automatic next_packet();
    block_t b;
    bit [47:0] target;
    bit [3:0] exit;
    fill_block(fetch_pc);
    fill_block({fetch_pc[47:5], 5'b0} + 32);
    b.epoch = epoch;
    b.pc = fetch_pc;
    b.ftq = fetch_ftq;
    b.taken = 0;
    b.exit = 0;
    b.target = 0;
    b.fault = ($urandom_range(0, 99) < fault_percent) ||
        (fetch_pc[4:0] == 0 && pair_reaches(fetch_pc) && $urandom_range(0, 2) == 0);
    b.cause = $urandom_range(0, 1) ? EXC_INSN_PAGE : EXC_INSN_ACCESS;
    if (!no_prediction && !b.fault && $urandom_range(0, 99) < predict_percent) begin
      b.taken = 1;
      if ($urandom_range(0, 2) != 0 && find_control(fetch_pc, exit, target)) begin
        b.exit   = exit;
        b.target = target;
      end else begin
        b.exit   = 4'($urandom_range(fetch_pc[4:1], 15));
        b.target = random_pc();
      end
    end
    no_prediction = 0;
    by_ftq[b.ftq] = b;
    packet.valid       <= 1'b1;
    packet.pc          <= '{invalid: 1'b0, addr: fetch_pc};
    packet.ftq         <= b.ftq;
    packet.fault_valid <= b.fault;
    packet.fault_cause <= b.cause;
    for (int h = 0; h < 16; h++) begin
      packet.halfword_valid[h] <= !b.fault && (h >= fetch_pc[4:1]);
      packet.data[h]           <= b.fault ? 16'hxxxx : read_half({fetch_pc[47:5], 5'(h * 2)});
    end
    sent.push_back(b);
    fetch_ftq = fetch_ftq + 1'b1;
    fetch_pc  = b.taken ? b.target : {fetch_pc[47:5], 5'b0} + 32;
  endtask

  // prediction lookup
  always_comb begin
    predict.pred_taken  = by_ftq[predict.read_ftq].taken;
    predict.pred_offset = by_ftq[predict.read_ftq].exit;
    predict.pred_target = '{invalid: 1'b0, addr: by_ftq[predict.read_ftq].target};
  end

  // branch record model
  typedef struct {
    brq_idx_t idx;
    bit       jalr;
    bit       call;
    bit       ret;
    ftq_idx_t ftq;
    bit [3:0] offset;
    bit       straddle;
  } record_t;
  record_t records[$];
  brq_idx_t next_record;
  bit record_stall;

  always_comb begin
    for (int i = 0; i < DECODE_WIDTH; i++) begin
      predict.record_ready[i] = !record_stall;
      predict.record_idx[i]   = next_record;
    end
  end

  // walk of the reference model
  int walk_block;
  bit [47:0] walk_pc;
  int walk_epoch;
  bit walk_stopped;
  bit expect_redirect;
  bit [47:0] expect_redirect_pc;
  bit [47:0] expect_redirect_link;
  bit expect_redirect_taken;
  bit expect_redirect_call;
  bit expect_redirect_straddle;
  ftq_idx_t expect_redirect_ftq;
  bit [1:0] model_fs;
  bit [2:0] model_frm;
  priv_e model_priv;

  typedef struct {
    bit         cut;
    bit         fault;
    exc_cause_e cause;
    bit         upper;
    bit [31:0]  raw;
    bit         rvc;
    bit [31:0]  insn;
    bit         rvc_ok;
    int         end_block;
    bit [3:0]   end_offset;
    // a wide instruction whose halves lie in two blocks
    bit         straddle;
    int         start_block;
    bit         exit;
    bit [47:0]  exit_target;
    int         next_block;
    bit [47:0]  next_pc;
  } fetched_t;

  function automatic bit block_live(int b, bit [47:0] pc);
    return (sent[b].pc[47:5] == pc[47:5]) && (pc >= sent[b].pc) &&
        (!sent[b].taken || pc[4:1] <= sent[b].exit);
  endfunction

  // instruction at the walk position, following blocks as fetch sent them
  function automatic void fetch_at(int block, bit [47:0] pc, output fetched_t f);
    int nb;
    f = '{cause: EXC_INSN_ACCESS, default: 0};
    f.end_block = block;
    f.start_block = block;
    if (sent[block].fault) begin
      f.fault = 1;
      f.cause = sent[block].cause;
      f.next_block = block;
      return;
    end
    f.raw = {16'b0, read_half(pc)};
    if (f.raw[1:0] != 2'b11) begin
      f.rvc = 1;
      f.insn = expand(f.raw[15:0], f.rvc_ok);
      f.end_offset = pc[4:1];
    end else if (block_live(block, pc + 2)) begin
      f.raw = {read_half(pc + 2), f.raw[15:0]};
      f.insn = f.raw;
      f.end_offset = pc[4:1] + 1;
    end else if (sent[block].taken) begin
      f.cut = 1;
      return;
    end else begin
      nb = block + 1;
      while (nb < sent.size() && sent[nb].epoch != walk_epoch) nb++;
      if (nb >= sent.size()) begin
        f.cut = 1;
        return;
      end
      f.end_block = nb;
      if (sent[nb].fault) begin
        f.fault = 1;
        f.upper = 1;
        f.cause = sent[nb].cause;
        return;
      end
      f.raw = {read_half(pc + 2), f.raw[15:0]};
      f.insn = f.raw;
      f.end_offset = 0;
      f.straddle = 1;
      checked_straddles++;
    end
    f.exit = sent[f.end_block].taken && (f.end_offset == sent[f.end_block].exit);
    f.exit_target = sent[f.end_block].target;
    f.next_pc = pc + (f.rvc ? 2 : 4);
    f.next_block = f.end_block;
    if (f.exit) begin
      f.next_pc = f.exit_target;
      f.next_block = f.end_block + 1;
    end else if (f.end_offset == 15) begin
      f.next_block = f.end_block + 1;
    end
  endfunction

  function automatic void advance_walk(fetched_t f);
    walk_pc = f.next_pc;
    walk_block = f.next_block;
    while (walk_block < sent.size() && sent[walk_block].epoch != walk_epoch) walk_block++;
  endfunction

  function automatic bit [47:0] add_offset(bit [47:0] pc, bit [31:0] offset);
    return pc + {{16{offset[31]}}, offset};
  endfunction

  function automatic bit fits32(longint value);
    return (value >= -(64'sd1 <<< 31)) && (value < (64'sd1 <<< 31));
  endfunction

  // pair rules, written from the fusion list
  function automatic fuse_e pair_kind(bit [31:0] a, bit [31:0] b, output bit [31:0] value);
    bit [4:0] rd;
    longint sum;
    rd = a[11:7];
    value = 0;
    if (rd == 0) return FUSE_NONE;
    if (a[6:0] == 7'h37 && b[6:0] == 7'h13 && b[14:12] == 0 && b[11:7] == rd && b[19:15] == rd) begin
      sum   = longint'(signed'({a[31:12], 12'b0})) + longint'(signed'(b[31:20]));
      value = sum[31:0];
      if (fits32(sum)) return FUSE_LUI_ADDI;
    end
    if (a[6:0] == 7'h17 && b[6:0] == 7'h67 && b[14:12] == 0 && b[11:7] == rd && b[19:15] == rd) begin
      sum   = longint'(signed'({a[31:12], 12'b0})) + longint'(signed'(b[31:20]));
      value = sum[31:0];
      if (fits32(sum)) return FUSE_AUIPC_JALR;
    end
    if (a[6:0] == 7'h13 && a[14:12] == 1 && a[31:25] == 0 && a[24:20] inside {[1:3]} &&
        b[6:0] == 7'h33 && b[31:25] == 0 && b[14:12] == 0 && b[11:7] == rd &&
        ((b[19:15] == rd) != (b[24:20] == rd)))
      return FUSE_SHIFT_ADD;
    if (((a[6:0] == 7'h33 && a[31:25] == 0) || a[6:0] == 7'h13) && a[14:12] inside {2, 3} &&
        b[6:0] == 7'h63 && b[14:12] inside {0, 1} &&
        ((b[19:15] == rd && b[24:20] == 0) || (b[24:20] == rd && b[19:15] == 0)))
      return FUSE_CMP_BRANCH;
    return FUSE_NONE;
  endfunction

  function automatic bit zero_idiom(bit [31:0] x);
    if (x[11:7] == 0) return 0;
    if (x[6:0] == 7'h13 && x[14:12] == 0 && x[19:15] == 0 && x[31:20] == 0) return 1;
    if (x[6:0] == 7'h33 && x[19:15] == x[24:20] &&
        ((x[31:25] == 7'h20 && x[14:12] == 0) || (x[31:25] == 0 && x[14:12] == 4)))
      return 1;
    if (x[6:0] == 7'h33 && x[19:15] == 0 && x[24:20] == 0 &&
        ((x[31:25] == 0 && x[14:12] inside {0, 6, 1, 5}) || (x[31:25] == 7'h20 && x[14:12] == 5)))
      return 1;
    return 0;
  endfunction

  function automatic bit link(bit [4:0] r);
    return r == 1 || r == 5;
  endfunction

  task automatic compare_op(macro_op_t op, ref_op_t r, string what);
    string id;
    id = $sformatf("%s pc %h insn %h", what, op.pc.addr, op.insn);
    if (op.f.fu != r.fu) fail($sformatf("%s fu %s expected %s", id, op.f.fu.name(), r.fu.name()));
    if (r.check_op && op.f.op != op_t'(r.op))
      fail($sformatf("%s op %0d expected %0d", id, op.f.op, r.op));
    if (r.fu == FU_BRANCH && op.f.br_cond != r.br_cond) fail($sformatf("%s br_cond", id));
    if (r.check_imm && op.f.imm != r.imm)
      fail($sformatf("%s imm %h expected %h", id, op.f.imm, r.imm));
    if (r.fu == FU_BRANCH && r.br_cond != BR_JALR && op.f.br_offset != r.br_offset)
      fail($sformatf("%s br_offset %h expected %h", id, op.f.br_offset, r.br_offset));
    if (r.check_mem && (op.f.mem_size != r.mem_size || op.f.mem_unsigned != r.mem_unsigned))
      fail($sformatf("%s mem size", id));
    if (r.check_fmt && op.f.fp_fmt != r.fp_fmt) fail($sformatf("%s fp_fmt", id));
    if (r.check_rm && op.f.rm != r.rm) fail($sformatf("%s rm", id));
    if (r.fu == FU_CSR && op.f.csr_addr != r.csr_addr) fail($sformatf("%s csr", id));
    if (op.f.serialize != r.serialize) fail($sformatf("%s serialize", id));
    if (op.rs1_valid != r.rs1_valid || (r.rs1_valid && (op.rs1 != r.rs1 || op.rs1_fp != r.rs1_fp)))
      fail($sformatf("%s rs1 %0d/%0d expected %0d/%0d", id, op.rs1, op.rs1_valid, r.rs1, r.rs1_valid
           ));
    if (op.rs2_valid != r.rs2_valid || (r.rs2_valid && (op.rs2 != r.rs2 || op.rs2_fp != r.rs2_fp)))
      fail($sformatf("%s rs2 %0d/%0d expected %0d/%0d", id, op.rs2, op.rs2_valid, r.rs2, r.rs2_valid
           ));
    if (op.rs3_valid != r.rs3_valid || (r.rs3_valid && op.rs3 != r.rs3))
      fail($sformatf("%s rs3", id));
    if (op.rd_valid != r.rd_valid || (r.rd_valid && (op.rd != r.rd || op.rd_fp != r.rd_fp)))
      fail($sformatf("%s rd %0d/%0d expected %0d/%0d", id, op.rd, op.rd_valid, r.rd, r.rd_valid));
  endtask

  // check one macro-op; returns 1 when a redirect must follow
  task automatic check_op(macro_op_t op, bit [47:0] next_in_group_pc, bit has_next);
    fetched_t f, g;
    ref_op_t r, r2;
    fuse_e kind, model_kind;
    bit [31:0] value;
    bit [47:0] target;
    bit [47:0] fall;
    bit exit;
    bit [47:0] exit_target;
    int end_block;
    bit end_straddle;
    int start_block;
    bit [3:0] end_offset;
    bit record;
    record_t rec;

    if (walk_stopped) begin
      fail($sformatf("macro-op at %h after a fault", op.pc.addr));
      return;
    end
    if (expect_redirect) begin
      fail($sformatf(
           "macro-op at %h before the expected redirect to %h", op.pc.addr, expect_redirect_pc));
      expect_redirect = 0;
    end
    if (walk_block < 0 || walk_block >= sent.size()) begin
      fail($sformatf("macro-op at %h outside the fetched blocks", op.pc.addr));
      return;
    end
    if (op.pc.addr != walk_pc) begin
      fail($sformatf("pc %h expected %h", op.pc.addr, walk_pc));
      return;
    end
    fetch_at(walk_block, walk_pc, f);
    checked_ops++;

    // faults
    if (f.fault) begin
      if (!op.fault.valid || op.fault.cause != f.cause || op.fault.tval_upper != f.upper ||
          op.f.fu != FU_NONE)
        fail($sformatf("fetch fault at %h not reported", walk_pc));
      if (f.upper) checked_straddle_faults++;
      else checked_faults++;
      walk_stopped = 1;
      return;
    end
    if (f.cut) begin
      fail($sformatf("macro-op at %h where the block was cut", walk_pc));
      return;
    end
    if (op.insn != f.raw) fail($sformatf("insn %h expected %h at %h", op.insn, f.raw, walk_pc));
    if (op.f.rvc != f.rvc) fail($sformatf("rvc at %h", walk_pc));
    if (f.rvc) checked_rvc++;

    r = decode(f.insn, model_fs, model_frm, model_priv);
    if (f.rvc && !f.rvc_ok) r.legal = 0;
    if (!r.legal) begin
      if (!op.fault.valid || op.fault.cause != EXC_ILLEGAL || op.f.fu != FU_NONE)
        fail($sformatf("illegal %h at %h not flagged", f.raw, walk_pc));
      checked_illegal++;
      exit = f.exit;
      if (exit) begin
        expect_redirect          = 1;
        expect_redirect_pc       = walk_pc + (f.rvc ? 2 : 4);
        expect_redirect_link     = expect_redirect_pc;
        expect_redirect_taken    = 0;
        expect_redirect_call     = 0;
        expect_redirect_straddle = f.straddle;
        expect_redirect_ftq      = sent[f.end_block].ftq;
      end
      advance_walk(f);
      if (exit) walk_pc = expect_redirect_pc;
      return;
    end
    if (op.fault.valid) fail($sformatf("legal %h at %h flagged", f.raw, walk_pc));

    exit         = f.exit;
    exit_target  = f.exit_target;
    end_block    = f.end_block;
    end_offset   = f.end_offset;
    end_straddle = f.straddle;
    start_block  = f.start_block;
    fall         = walk_pc + (f.rvc ? 2 : 4);
    kind         = op.f.fuse;
    model_kind   = FUSE_NONE;

    // the next instruction, for fusion
    g            = '{cause: EXC_INSN_ACCESS, default: 0};
    if (!f.exit && f.next_block < sent.size()) begin
      fetch_at(f.next_block, f.next_pc, g);
      if (g.fault && f.next_block < sent.size()) begin
        // a fusable pair whose second half faulted stays split
        bit [31:0] second;
        bit second_ok;
        second = {read_half(f.next_pc + 2), read_half(f.next_pc)};
        if (second[1:0] != 2'b11) second = expand(second[15:0], second_ok);
        if (pair_kind(f.insn, second, value) != FUSE_NONE && op.f.fuse == FUSE_NONE)
          split_by_fault[pair_kind(f.insn, second, value)]++;
      end
      if (!g.fault && !g.cut) begin
        r2 = decode(g.insn, model_fs, model_frm, model_priv);
        if (r2.legal && !(g.rvc && !g.rvc_ok)) model_kind = pair_kind(f.insn, g.insn, value);
      end
    end

    if (kind != FUSE_NONE) begin
      if (kind != model_kind) begin
        fail($sformatf("fusion %s at %h, model says %s", kind.name(), walk_pc, model_kind.name()));
        return;
      end
      checked_fused[kind]++;
      if (op.insn2 != g.raw || op.f.rvc2 != g.rvc) fail($sformatf("insn2 at %h", walk_pc));
      exit         = g.exit;
      exit_target  = g.exit_target;
      end_block    = g.end_block;
      end_offset   = g.end_offset;
      end_straddle = g.straddle;
      start_block  = g.start_block;
      fall         = g.next_pc - 0;
      fall         = walk_pc + (f.rvc ? 2 : 4) + (g.rvc ? 2 : 4);
      case (kind)
        FUSE_LUI_ADDI: begin
          r.imm = value;
        end
        FUSE_AUIPC_JALR: begin
          r = r2;
          r.br_cond = BR_JAL;
          r.check_op = 0;
          r.imm = value;
          r.check_imm = 1;
          r.rs1_valid = 0;
        end
        FUSE_SHIFT_ADD: begin
          r.op = ALU_SH1ADD + f.insn[21:20] - 1;
          r.check_imm = 0;
          r.rs2_valid = 1;
          r.rs2 = (g.insn[19:15] == f.insn[11:7]) ? g.insn[24:20] : g.insn[19:15];
        end
        default: begin
          r.fu = FU_BRANCH;
          r.br_cond = (g.insn[14:12] == 0) ? BR_CMP_EQZ : BR_CMP_NEZ;
          r.br_offset = r2.br_offset + 4;
        end
      endcase
    end else begin
      if (model_kind != FUSE_NONE && has_next && next_in_group_pc == g.next_pc - (g.rvc ? 2 : 4) &&
          next_in_group_pc == f.next_pc)
        fail($sformatf("pair %s at %h not fused", model_kind.name(), walk_pc));
      if (zero_idiom(f.insn) && r.fu == FU_ALU) begin
        if (!op.f.zero_idiom) fail($sformatf("zero idiom at %h missed", walk_pc));
        r.rs1_valid = 0;
        r.rs2_valid = 0;
        checked_zero++;
      end else if (op.f.zero_idiom) begin
        fail($sformatf("zero idiom at %h wrongly set", walk_pc));
      end
      if (!r.rd_valid && r.fu inside {FU_ALU, FU_MUL, FU_DIV}) begin
        r.fu = FU_NONE;
        r.check_op = 0;
        r.rs1_valid = 0;
        r.rs2_valid = 0;
      end
    end
    compare_op(op, r, "macro-op");

    // prediction, records and redirects
    record = 0;
    if (op.pred.ftq != sent[end_block].ftq) fail($sformatf("pred.ftq at %h", walk_pc));
    if (r.fu == FU_BRANCH && r.br_cond == BR_JAL) begin
      if (kind == FUSE_AUIPC_JALR) target = add_offset(walk_pc, value) & ~48'd1;
      else target = walk_pc + {{27{r.br_offset[20]}}, r.br_offset};
      if (!op.pred.taken || op.pred.target.addr != target)
        fail($sformatf("jump prediction at %h", walk_pc));
      if (!exit || exit_target != target) begin
        expect_redirect          = 1;
        expect_redirect_pc       = target;
        expect_redirect_link     = fall;
        expect_redirect_taken    = 1;
        expect_redirect_call     = r.rd_valid && link(r.rd);
        expect_redirect_straddle = end_straddle;
        expect_redirect_ftq      = sent[end_block].ftq;
      end
    end else if (r.fu == FU_BRANCH) begin
      record = 1;
      if (op.pred.taken != exit || op.pred.target.addr != (exit ? exit_target : fall))
        fail($sformatf("branch prediction at %h", walk_pc));
    end else if (exit) begin
      expect_redirect          = 1;
      expect_redirect_pc       = fall;
      expect_redirect_link     = fall;
      expect_redirect_taken    = 0;
      expect_redirect_call     = 0;
      expect_redirect_straddle = end_straddle;
      expect_redirect_ftq      = sent[end_block].ftq;
    end
    if (op.pred.brq_valid != record) fail($sformatf("brq_valid at %h", walk_pc));
    if (record) begin
      if (records.size() == 0) begin
        fail($sformatf("no record allocated for %h", walk_pc));
      end else begin
        rec = records.pop_front();
        checked_records++;
        // a straddling branch is recorded in its first block, at the offset of its first half
        if (rec.idx != op.pred.brq || rec.straddle != end_straddle ||
            rec.ftq != sent[end_straddle ? start_block : end_block].ftq ||
            rec.offset != (end_straddle ? 4'd15 : end_offset) ||
            rec.jalr != (r.br_cond == BR_JALR) ||
            rec.call != (r.br_cond == BR_JALR && r.rd_valid && link(
                r.rd
            )) || rec.ret != (r.br_cond == BR_JALR && link(
                r.rs1
            ) && !(r.rd_valid && link(
                r.rd
            ))))
          fail($sformatf(
               "record fields at %h: idx %0d/%0d ftq %0d/%0d off %0d/%0d jalr %0d call %0d ret %0d",
               walk_pc,
               rec.idx,
               op.pred.brq,
               rec.ftq,
               sent[end_block].ftq,
               rec.offset,
               end_offset,
               rec.jalr,
               rec.call,
               rec.ret
               ));
      end
    end

    // step past the macro-op
    if (kind != FUSE_NONE) advance_walk(g);
    else advance_walk(f);
    if (expect_redirect) walk_pc = expect_redirect_pc;
  endtask

  bit [47:0] redirect_pc_seen;
  int redirect_block_seen;
  struct {
    bit taken;
    bit [47:0] link;
    bit call;
    bit straddle;
    ftq_idx_t ftq;
  } redirect_seen;

  task automatic check_redirect();
    fetched_t f;
    checked_redirects++;
    if (!expect_redirect) begin
      // a split instruction at the walk position
      if (walk_block >= 0 && walk_block < sent.size()) fetch_at(walk_block, walk_pc, f);
      else f = '{cause: EXC_INSN_ACCESS, default: 0};
      if (!f.cut || !sent[walk_block].taken) begin
        fail($sformatf("unexpected redirect to %h (walk at %h)", redirect_pc_seen, walk_pc));
        return;
      end
      expect_redirect_pc    = walk_pc;
      expect_redirect_link  = walk_pc + 2;
      expect_redirect_taken = 0;
      expect_redirect_call  = 0;
      expect_redirect_straddle = 0;
      expect_redirect_ftq   = sent[walk_block].ftq;
    end
    if (redirect_pc_seen != expect_redirect_pc || redirect_seen.taken != expect_redirect_taken ||
        redirect_seen.link != expect_redirect_link || redirect_seen.call != expect_redirect_call ||
        redirect_seen.ftq != expect_redirect_ftq || redirect_seen.straddle != expect_redirect_straddle)
      fail($sformatf(
           "redirect %h/%0d/%h/%0d expected %h/%0d/%h/%0d",
           redirect_pc_seen,
           redirect_seen.taken,
           redirect_seen.link,
           redirect_seen.call,
           expect_redirect_pc,
           expect_redirect_taken,
           expect_redirect_link,
           expect_redirect_call
           ));
    expect_redirect = 0;
    walk_pc = redirect_pc_seen;
    walk_epoch++;
    walk_block = redirect_block_seen;
  endtask

  // restart after a kill
  task automatic restart(bit [47:0] pc);
    epoch++;
    walk_epoch      = epoch;
    walk_pc         = pc;
    walk_block      = sent.size();
    walk_stopped    = 0;
    expect_redirect = 0;
    fetch_pc        = pc;
    records.delete();
  endtask

  // output groups waiting for their redirect
  bit deferred_redirect;
  int kill_percent_tenths = 3;
  int stall_percent = 20;
  int fault_seen_cycles;
  int reset_left = 0;
  int resets_seen = 0;

  task automatic check_group(macro_op_t ops[DECODE_WIDTH], bit [DECODE_WIDTH-1:0] valid);
    for (int i = 0; i < DECODE_WIDTH; i++) begin
      if (valid[i]) begin
        if (i > 0 && !valid[i-1]) fail("macro-op valid bits not contiguous");
        check_op(ops[i], (i < DECODE_WIDTH - 1) ? ops[i+1].pc.addr : 48'd0,
                 (i < DECODE_WIDTH - 1) && valid[i+1]);
      end
    end
  endtask

  initial begin
    macro_op_t group[DECODE_WIDTH];
    bit kill;
    bit [47:0] kill_pc;
    bit accepted;
    bit record_bump;

    packet.valid      = 0;
    macro.ready       = 1;
    branch.valid      = 0;
    branch.mispredict = 0;
    flush.valid       = 0;
    csr.fs            = 2'b11;
    csr.frm           = 3'b000;
    csr.priv          = PRIV_M;
    model_fs          = 2'b11;
    model_frm         = 3'b000;
    model_priv        = PRIV_M;
    next_record       = 0;
    record_stall      = 0;
    fetch_ftq         = 0;
    no_prediction     = 0;
    for (int i = 0; i < FTQ_DEPTH; i++) by_ftq[i] = '{cause: EXC_INSN_ACCESS, default: 0};
    restart(RegionBase);

    repeat (4) @(posedge clk);
    rst_n <= 1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // a reset in mid-traffic, with a packet offered throughout and in the first cycle after it
      if (cycle == Cycles / 3) reset_left = 3;
      if (reset_left > 0) begin
        rst_n             = 0;
        branch.valid      = 0;
        branch.mispredict = 0;
        flush.valid       = 0;
        macro.ready       = 1;
        #1;
        if (packet.ready) fail("packet taken in reset");
        if (reset_left < 3 && ((|macro.valid) || predict.redirect_valid || (|predict.record_valid)))
          fail("decode output valid in reset");
        reset_left--;
        resets_seen++;
        @(posedge clk);
        if (reset_left == 0) begin
          deferred_redirect = 0;
          next_record <= 0;
          restart(random_pc());
          next_packet();
          rst_n <= 1;
        end
        continue;
      end

      kill = 0;
      if ($urandom_range(0, 999) < kill_percent_tenths || fault_seen_cycles == 3) begin
        kill    = 1;
        kill_pc = random_pc();
      end
      if (walk_stopped) fault_seen_cycles++;
      else fault_seen_cycles = 0;
      if (kill && $urandom_range(0, 1)) begin
        branch.valid      = 1;
        branch.mispredict = 1;
        flush.valid       = 0;
      end else begin
        branch.valid      = 0;
        branch.mispredict = 0;
        flush.valid       = kill;
      end
      macro.ready  = ($urandom_range(0, 99) >= stall_percent);
      record_stall = ($urandom_range(0, 99) < 10);

      #1;
      if (!kill) begin
        for (int i = 0; i < DECODE_WIDTH; i++) begin
          if (predict.record_valid[i] && predict.record_ready[i]) begin
            records.push_back('{idx: next_record, jalr: predict.record_jalr[i],
                              call: predict.record_call[i], ret: predict.record_return[i],
                              ftq: predict.record_ftq[i], offset: predict.record_offset[i],
                              straddle: predict.record_straddle[i]});
            record_bump = 1;
          end
        end
        accepted = macro.ready && (|macro.valid);
        if (accepted) begin
          for (int i = 0; i < DECODE_WIDTH; i++) group[i] = macro.op[i];
          check_group(group, macro.valid);
        end
        if (deferred_redirect && accepted) begin
          deferred_redirect = 0;
          check_redirect();
        end
        if (predict.redirect_valid) begin
          redirect_pc_seen    = predict.redirect_pc.addr;
          redirect_block_seen = sent.size();
          redirect_seen.taken = predict.redirect_taken;
          redirect_seen.link  = predict.redirect_link.addr;
          redirect_seen.call  = predict.redirect_call;
          redirect_seen.ftq   = predict.redirect_ftq;
          redirect_seen.straddle = predict.redirect_straddle;
          if ((|macro.valid) && !accepted) deferred_redirect = 1;
          else check_redirect();
        end
      end

      // fetch side, changed at the edge
      @(posedge clk);
      if (record_bump) next_record <= next_record + 1'b1;
      record_bump = 0;
      if (kill) begin
        // the csr state changes only with the pipeline empty
        if (cycle > Cycles / 2) begin
          csr.fs <= ($urandom_range(0, 7) == 0) ? 2'b00 : 2'b11;
          csr.frm <= ($urandom_range(
              0, 7
          ) == 0) ? 3'($urandom_range(
              5, 7
          )) : 3'($urandom_range(
              0, 4
          ));
          csr.priv <= ($urandom_range(
              0, 3
          ) == 0) ? PRIV_U : (($urandom_range(
              0, 2
          ) == 0) ? PRIV_S : PRIV_M);
        end
        deferred_redirect = 0;
        restart(kill_pc);
        packet.valid <= 0;
      end else if (predict.redirect_valid) begin
        epoch++;
        fetch_pc      = predict.redirect_pc.addr;
        no_prediction = !predict.redirect_taken;
        packet.valid <= 0;
      end else if (!packet.valid || packet.ready) begin
        if ($urandom_range(0, 99) < 80) next_packet();
        else packet.valid <= 0;
      end
      #1;
      model_fs   = csr.fs;
      model_frm  = csr.frm;
      model_priv = csr.priv;
    end

    // drain
    @(negedge clk);
    $display("macro-ops %0d: rvc %0d, straddles %0d, illegal %0d, zero idioms %0d", checked_ops,
             checked_rvc, checked_straddles, checked_illegal, checked_zero);
    $display("fused: lui/addi %0d, auipc/jalr %0d, shift/add %0d, compare/branch %0d",
             checked_fused[FUSE_LUI_ADDI], checked_fused[FUSE_AUIPC_JALR],
             checked_fused[FUSE_SHIFT_ADD], checked_fused[FUSE_CMP_BRANCH]);
    $display("faults %0d, straddle faults %0d, redirects %0d, records %0d", checked_faults,
             checked_straddle_faults, checked_redirects, checked_records);
    $display(
        "pairs split by a fault of the second half: lui/addi %0d, auipc/jalr %0d, shift/add %0d, compare/branch %0d",
        split_by_fault[FUSE_LUI_ADDI], split_by_fault[FUSE_AUIPC_JALR],
        split_by_fault[FUSE_SHIFT_ADD], split_by_fault[FUSE_CMP_BRANCH]);
    for (int k = 1; k < 5; k++)
    if (split_by_fault[k] == 0) fail("a fusion pattern never met a faulting second half");
    if (resets_seen == 0) fail("no reset in mid-traffic");
    if (checked_ops < 1000 || checked_straddle_faults == 0 || checked_redirects == 0)
      fail("coverage too low");
    for (int k = 1; k < 5; k++) if (checked_fused[k] == 0) fail("a fusion pattern was never seen");
    if (errors == 0) $display("PASS tb_decode");
    else $fatal(1, "FAIL tb_decode: %0d errors", errors);
    $finish;
  end

endmodule
