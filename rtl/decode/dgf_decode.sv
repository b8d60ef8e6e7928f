module dgf_decode
  import dgf_pkg::*;
  import dgf_decode_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          dgf_packet_if.decode  packet,
          dgf_predict_if.decode predict,
          dgf_macro_if.source   macro,
          dgf_branch_if.sink    branch,
          dgf_flush_if.sink     flush,
          dgf_csr_if.sink       csr
);

  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegT0 = 5'd5;

  // d1 results
  slot_t [DECODE_WIDTH-1:0] d1_slots;
  logic d1_release_valid;
  ftq_idx_t d1_release_ftq;
  logic d1_release_has_branch;

  vaddr_t [1:0] d1_packet_pc;
  vaddr_t [1:0] d1_packet_target;

  typedef struct packed {
    slot_t [DECODE_WIDTH-1:0] slots;
    vaddr_t [1:0]             packet_pc;
    vaddr_t [1:0]             packet_target;
    logic                     release_valid;
    ftq_idx_t                 release_ftq;
    logic                     release_has_branch;
  } group_t;

  // skid place, written from d1 while d2 may be held
  group_t d1_group;
  group_t skid;
  group_t d2_next;
  logic skid_valid;

  // d2 register
  slot_t [DECODE_WIDTH-1:0] d2_slots;
  vaddr_t [1:0] d2_packet_pc;
  vaddr_t [1:0] d2_packet_target;
  vaddr_t [DECODE_WIDTH-1:0] slot_pc;
  vaddr_t [DECODE_WIDTH-1:0] jump_target;
  vaddr_t [DECODE_WIDTH-1:0] pair_target;
  vaddr_t [DECODE_WIDTH-1:0] single_next;
  vaddr_t [DECODE_WIDTH-1:0] pair_next;
  vaddr_t [DECODE_WIDTH-1:0] slot_target;
  logic d2_valid;
  logic d2_release_valid;
  ftq_idx_t d2_release_ftq;
  logic d2_release_has_branch;

  // d2 decode
  logic [DECODE_WIDTH-1:0][31:0] expanded;
  logic [DECODE_WIDTH-1:0] rvc_illegal;
  macro_op_t [DECODE_WIDTH-1:0] single;
  logic [DECODE_WIDTH-1:0] illegal;
  logic [DECODE_WIDTH-1:0] decodable;

  // fusion, redirect, records
  macro_op_t [DECODE_WIDTH-1:0] merged;
  logic [DECODE_WIDTH-1:0] merged_valid;
  logic [DECODE_WIDTH-1:0] merged_record;
  logic [DECODE_WIDTH-1:0] merged_jalr;
  logic [DECODE_WIDTH-1:0] merged_call;
  logic [DECODE_WIDTH-1:0] merged_return;
  logic [DECODE_WIDTH-1:0][FETCH_OFFSET_W-1:1] merged_offset;
  logic [DECODE_WIDTH-1:0] merged_straddle;
  logic redirect;
  vaddr_t redirect_pc;
  ftq_idx_t redirect_ftq;
  logic redirect_taken;
  logic redirect_straddle;
  logic redirect_call;
  vaddr_t redirect_link;

  macro_op_t [DECODE_WIDTH-1:0] packed_ops;
  logic [DECODE_WIDTH-1:0] packed_valid;
  logic [DECODE_WIDTH-1:0] packed_record;
  logic [DECODE_WIDTH-1:0] packed_jalr;
  logic [DECODE_WIDTH-1:0] packed_call;
  logic [DECODE_WIDTH-1:0] packed_return;
  logic [DECODE_WIDTH-1:0][FETCH_OFFSET_W-1:1] packed_offset;
  logic [DECODE_WIDTH-1:0] packed_straddle;

  // flow control
  logic kill;
  logic output_free;
  logic out_offered;
  logic out_release;
  logic [DECODE_WIDTH-1:0] out_record;
  logic [DECODE_WIDTH-1:0] out_jalr;
  logic [DECODE_WIDTH-1:0] out_call;
  logic [DECODE_WIDTH-1:0] out_return;
  logic [DECODE_WIDTH-1:0][FETCH_OFFSET_W-1:1] out_offset;
  logic [DECODE_WIDTH-1:0] out_straddle;
  logic d2_free;
  logic d2_advance;
  logic d1_advance;
  logic d1_pushed;
  logic redirect_pending;
  logic redirect_held;

  // output register
  macro_op_t [DECODE_WIDTH-1:0] out_ops;
  logic [DECODE_WIDTH-1:0] out_valid;

  assign kill = (branch.valid && branch.mispredict) || flush.valid;

  // d1
  assign predict.read_ftq = packet.ftq;
  assign predict.read_valid = packet.valid && packet.ready;

  dgf_decode_align u_align (
      .clk               (clk),
      .rst_n             (rst_n),
      .packet            (packet),
      .pred_taken        (predict.pred_taken),
      .pred_offset       (predict.pred_offset),
      .pred_target       (predict.pred_target),
      .advance           (d1_advance),
      .hold              (redirect_pending || redirect_held || kill),
      .clear             (kill || redirect),
      .slots             (d1_slots),
      .packet_pc         (d1_packet_pc),
      .packet_target     (d1_packet_target),
      .release_valid     (d1_release_valid),
      .release_ftq       (d1_release_ftq),
      .release_has_branch(d1_release_has_branch)
  );

  assign d1_group = '{
          slots: d1_slots,
          packet_pc: d1_packet_pc,
          packet_target: d1_packet_target,
          release_valid: d1_release_valid,
          release_ftq: d1_release_ftq,
          release_has_branch: d1_release_has_branch
      };

  // The skid place is written whenever it is empty at the start of the cycle and kept only when
  // d2 does not take the group, so that neither the aligner nor the skid write waits for rename.
  always_ff @(posedge clk) begin
    if (!rst_n || kill || redirect) begin
      skid_valid <= 1'b0;
    end else if (skid_valid) begin
      skid_valid <= !d2_free;
    end else begin
      skid_valid <= d1_pushed && !d2_free;
    end
  end

  always_ff @(posedge clk) begin
    if (!skid_valid) skid <= d1_group;
  end

  // d2 register
  assign d2_next = skid_valid ? skid : d1_group;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d2_valid         <= 1'b0;
      d2_release_valid <= 1'b0;
    end else if (kill || (redirect && d2_free)) begin
      d2_valid         <= 1'b0;
      d2_release_valid <= 1'b0;
    end else if (d2_free) begin
      d2_valid         <= skid_valid || d1_pushed;
      d2_release_valid <= d2_next.release_valid && (skid_valid || d1_advance);
    end
  end

  always_ff @(posedge clk) begin
    if (d2_free) begin
      d2_slots              <= d2_next.slots;
      d2_packet_pc          <= d2_next.packet_pc;
      d2_packet_target      <= d2_next.packet_target;
      d2_release_ftq        <= d2_next.release_ftq;
      d2_release_has_branch <= d2_next.release_has_branch;
    end
  end

  // d2 decode
  for (genvar i = 0; i < DECODE_WIDTH; i++) begin : g_slot
    logic [31:0] insn;
    dgf_decode_rvc u_rvc (
        .parcel (d2_slots[i].raw[15:0]),
        .insn   (insn),
        .illegal(rvc_illegal[i])
    );
    assign expanded[i] = d2_slots[i].rvc ? insn : d2_slots[i].raw;

    dgf_decode_insn u_insn (
        .insn     (expanded[i]),
        .fs       (csr.fs),
        .frm      (csr.frm),
        .priv     (csr.priv),
        .f        (single[i].f),
        .rs1      (single[i].rs1),
        .rs1_valid(single[i].rs1_valid),
        .rs1_fp   (single[i].rs1_fp),
        .rs2      (single[i].rs2),
        .rs2_valid(single[i].rs2_valid),
        .rs2_fp   (single[i].rs2_fp),
        .rs3      (single[i].rs3),
        .rs3_valid(single[i].rs3_valid),
        .rd       (single[i].rd),
        .rd_valid (single[i].rd_valid),
        .rd_fp    (single[i].rd_fp),
        .illegal  (illegal[i])
    );

    // pc and predicted target come from the slot's packets
    always_comb begin
      slot_pc[i] = d2_packet_pc[d2_slots[i].start_second];
      slot_pc[i].addr[FETCH_OFFSET_W-1:0] = {d2_slots[i].start_offset, 1'b0};
    end
    assign slot_target[i] = d2_packet_target[d2_slots[i].end_second];

    assign single[i].pc = slot_pc[i];
    assign single[i].insn = d2_slots[i].raw;
    assign single[i].insn2 = '0;
    assign single[i].pred = '0;
    assign single[i].fault = d2_slots[i].fault;

    assign decodable[i] = d2_valid && d2_slots[i].valid && !d2_slots[i].cut &&
        !d2_slots[i].fault.valid && !illegal[i] && !(d2_slots[i].rvc && rvc_illegal[i]);
  end

  // jump targets and next pcs of every slot, ahead of decode so that the redirect check waits
  // only for the compare. each sum adds the offset below a split bit and takes the bits above
  // from the packet pc, plus or minus one, by the low carry and the offset sign.
  localparam int NextSplit = FETCH_OFFSET_W + 1;
  localparam int JumpSplit = 21;
  localparam int PairSplit = 32;
  localparam logic [VADDR_W:0] NextUnit = (VADDR_W + 1)'(1) << NextSplit;
  localparam logic [VADDR_W:0] JumpUnit = (VADDR_W + 1)'(1) << JumpSplit;
  localparam logic [VADDR_W:0] PairUnit = (VADDR_W + 1)'(1) << PairSplit;

  typedef struct packed {
    logic [VADDR_W:0] same;
    logic [VADDR_W:0] up;
    logic [VADDR_W:0] down;
  } upper_t;

  upper_t [1:0] next_upper;
  upper_t [1:0] jump_upper;
  upper_t [1:0] pair_upper;
  vaddr_t [DECODE_WIDTH-1:0] link_next;

  function automatic upper_t upper_of(logic [VADDR_W-1:0] pc, logic [VADDR_W:0] unit);
    upper_t upper;
    upper.same = {pc[VADDR_W-1], pc} & ~(unit - 1'b1);
    upper.up   = upper.same + unit;
    upper.down = upper.same - unit;
    return upper;
  endfunction

  function automatic vaddr_t join_sum(logic invalid, upper_t upper, logic carry, logic negative,
                                      logic [VADDR_W:0] low, logic [VADDR_W:0] unit);
    logic [VADDR_W:0] high;
    logic [VADDR_W:0] sum;
    vaddr_t result;
    high = (carry == negative) ? upper.same : (carry ? upper.up : upper.down);
    sum = high | (low & (unit - 1'b1));
    result.addr = sum[VADDR_W-1:0];
    result.invalid = invalid || (sum[VADDR_W] != sum[VADDR_W-1]);
    return result;
  endfunction

  for (genvar p = 0; p < 2; p++) begin : g_upper
    assign next_upper[p] = upper_of(d2_packet_pc[p].addr, NextUnit);
    assign jump_upper[p] = upper_of(d2_packet_pc[p].addr, JumpUnit);
    assign pair_upper[p] = upper_of(d2_packet_pc[p].addr, PairUnit);
  end

  for (genvar i = 0; i < DECODE_WIDTH; i++) begin : g_target
    localparam int Next = (i + 1) % DECODE_WIDTH;
    logic side;
    logic [JumpSplit-1:0] jump_offset;
    logic [31:0] pair_offset;
    logic [NextSplit-1:0] single_length;
    logic [NextSplit-1:0] pair_length;
    logic [JumpSplit:0] jump_low;
    logic [PairSplit:0] pair_low;
    logic [NextSplit:0] single_low;
    logic [NextSplit:0] pair_next_low;
    logic [NextSplit:0] link_low;
    vaddr_t pair_sum;

    assign side = d2_slots[i].start_second;
    assign jump_offset = {
      expanded[i][31], expanded[i][19:12], expanded[i][20], expanded[i][30:21], 1'b0
    };
    assign pair_offset = {expanded[i][31:12], 12'b0} + {{20{expanded[Next][31]}}, expanded[Next][31:20]};
    assign single_length = d2_slots[i].rvc ? NextSplit'(2) : NextSplit'(4);
    assign pair_length = single_length + (d2_slots[Next].rvc ? NextSplit'(2) : NextSplit'(4));

    assign jump_low = {1'b0, slot_pc[i].addr[JumpSplit-1:0]} + {1'b0, jump_offset};
    assign pair_low = {1'b0, slot_pc[i].addr[PairSplit-1:0]} + {1'b0, pair_offset};
    assign single_low = {1'b0, slot_pc[i].addr[NextSplit-1:0]} + {1'b0, single_length};
    assign pair_next_low = {1'b0, slot_pc[i].addr[NextSplit-1:0]} + {1'b0, pair_length};
    assign link_low = {1'b0, slot_pc[i].addr[NextSplit-1:0]} + (NextSplit + 1)'(2);

    assign jump_target[i] = join_sum(
        slot_pc[i].invalid,
        jump_upper[side],
        jump_low[JumpSplit],
        jump_offset[JumpSplit-1],
        (VADDR_W + 1)'(jump_low),
        JumpUnit
    );
    assign pair_sum = join_sum(
        slot_pc[i].invalid,
        pair_upper[side],
        pair_low[PairSplit],
        pair_offset[31],
        (VADDR_W + 1)'(pair_low),
        PairUnit
    );
    assign pair_target[i] = '{
            invalid: pair_sum.invalid,
            addr: {pair_sum.addr[VADDR_W-1:1], 1'b0}
        };
    assign single_next[i] = join_sum(
        slot_pc[i].invalid,
        next_upper[side],
        single_low[NextSplit],
        1'b0,
        (VADDR_W + 1)'(single_low),
        NextUnit
    );
    assign pair_next[i] = join_sum(
        slot_pc[i].invalid,
        next_upper[side],
        pair_next_low[NextSplit],
        1'b0,
        (VADDR_W + 1)'(pair_next_low),
        NextUnit
    );
    assign link_next[i] = join_sum(
        slot_pc[i].invalid,
        next_upper[side],
        link_low[NextSplit],
        1'b0,
        (VADDR_W + 1)'(link_low),
        NextUnit
    );
  end

  // An upper immediate plus a sign-extended 12-bit one leaves the 32-bit range only from the
  // lowest upper immediate with a negative addend, so fusion tests that instead of the sum.
  function automatic logic pair_fits(logic [19:0] upper, logic negative);
    return !(negative && (upper == 20'h80000));
  endfunction

  // fusion, redirect and prediction
  always_comb begin
    logic [DECODE_WIDTH-1:0] second_half;
    logic stop_after;
    macro_op_t op;
    logic [31:0] first_insn;
    logic [31:0] second_insn;
    logic [31:0] combined;
    logic fuse;
    fuse_e kind;
    logic [4:0] shift_amount;
    logic [4:0] add_other;
    logic add_fusable;
    logic rd_link;
    logic rs1_link;
    vaddr_t target;
    vaddr_t fall_through;
    logic [31:0] length;
    logic exit;
    vaddr_t exit_target;
    ftq_idx_t end_ftq;
    logic [FETCH_OFFSET_W-1:1] end_offset;
    logic end_straddle;

    merged            = '0;
    merged_valid      = '0;
    merged_record     = '0;
    merged_jalr       = '0;
    merged_call       = '0;
    merged_return     = '0;
    merged_offset     = '0;
    merged_straddle   = '0;
    second_half       = '0;
    stop_after        = 1'b0;
    redirect          = 1'b0;
    redirect_pc       = '0;
    redirect_ftq      = '0;
    redirect_taken    = 1'b0;
    redirect_straddle = 1'b0;
    redirect_call     = 1'b0;
    redirect_link     = '0;

    for (int i = 0; i < DECODE_WIDTH; i++) begin
      if (d2_valid && d2_slots[i].valid && !second_half[i] && !stop_after) begin
        op           = single[i];
        exit         = d2_slots[i].exit;
        exit_target  = slot_target[i];
        end_ftq      = d2_slots[i].ftq;
        end_offset   = d2_slots[i].end_offset;
        end_straddle = d2_slots[i].end_second && !d2_slots[i].start_second;
        length       = d2_slots[i].rvc ? 32'd2 : 32'd4;
        fuse         = 1'b0;
        kind         = FUSE_NONE;
        combined     = '0;

        // illegal encodings and faults become macro-ops that only trap
        if (d2_slots[i].fault.valid) begin
          op.f         = '0;
          op.f.fu      = FU_NONE;
          op.rs1_valid = 1'b0;
          op.rs2_valid = 1'b0;
          op.rs3_valid = 1'b0;
          op.rd_valid  = 1'b0;
          op.insn      = '0;
        end else if (!decodable[i] && !d2_slots[i].cut) begin
          op.f.fu        = FU_NONE;
          op.rs1_valid   = 1'b0;
          op.rs2_valid   = 1'b0;
          op.rs3_valid   = 1'b0;
          op.rd_valid    = 1'b0;
          op.fault.valid = 1'b1;
          op.fault.cause = EXC_ILLEGAL;
        end
        op.f.rvc = d2_slots[i].rvc;

        // pairs
        if ((i < DECODE_WIDTH - 1) && decodable[i] && !exit && decodable[(i+1)%DECODE_WIDTH]) begin
          first_insn   = expanded[i];
          second_insn  = expanded[(i+1)%DECODE_WIDTH];
          shift_amount = first_insn[24:20];
          add_fusable  = 1'b0;
          add_other    = '0;
          if (second_insn[19:15] == first_insn[11:7]) begin
            add_other   = second_insn[24:20];
            add_fusable = (second_insn[24:20] != first_insn[11:7]);
          end else if (second_insn[24:20] == first_insn[11:7]) begin
            add_other   = second_insn[19:15];
            add_fusable = 1'b1;
          end

          // lui then addi of the same register
          if ((first_insn[6:0] == 7'b0110111) && (second_insn[6:0] == 7'b0010011) &&
              (second_insn[14:12] == 3'b000) && (second_insn[11:7] == first_insn[11:7]) &&
              (second_insn[19:15] == first_insn[11:7]) && (first_insn[11:7] != '0)) begin
            combined = {first_insn[31:12], 12'b0} +
                {{20{second_insn[31]}}, second_insn[31:20]};
            if (pair_fits(first_insn[31:12], second_insn[31])) begin
              fuse = 1'b1;
              kind = FUSE_LUI_ADDI;
            end
          end

          // auipc then jalr through the same register
          if ((first_insn[6:0] == 7'b0010111) && (second_insn[6:0] == 7'b1100111) &&
              (second_insn[14:12] == 3'b000) && (second_insn[11:7] == first_insn[11:7]) &&
              (second_insn[19:15] == first_insn[11:7]) && (first_insn[11:7] != '0)) begin
            combined = {first_insn[31:12], 12'b0} +
                {{20{second_insn[31]}}, second_insn[31:20]};
            if (pair_fits(first_insn[31:12], second_insn[31])) begin
              fuse = 1'b1;
              kind = FUSE_AUIPC_JALR;
            end
          end

          // slli by one to three, then add into the same register
          if ((first_insn[6:0] == 7'b0010011) && (first_insn[14:12] == 3'b001) &&
              (first_insn[31:25] == 7'b0) && (shift_amount >= 5'd1) && (shift_amount <= 5'd3) &&
              (second_insn[6:0] == 7'b0110011) && (second_insn[31:25] == 7'b0) &&
              (second_insn[14:12] == 3'b000) && (second_insn[11:7] == first_insn[11:7]) &&
              (first_insn[11:7] != '0) && add_fusable) begin
            fuse = 1'b1;
            kind = FUSE_SHIFT_ADD;
          end

          // compare, then beq or bne of its result against x0
          if ((((first_insn[6:0] == 7'b0110011) && (first_insn[31:25] == 7'b0)) ||
               (first_insn[6:0] == 7'b0010011)) &&
              ((first_insn[14:12] == 3'b010) || (first_insn[14:12] == 3'b011)) &&
              (second_insn[6:0] == 7'b1100011) && (second_insn[14:13] == 2'b00) &&
              (first_insn[11:7] != '0) &&
              (((second_insn[19:15] == first_insn[11:7]) && (second_insn[24:20] == '0)) ||
               ((second_insn[24:20] == first_insn[11:7]) && (second_insn[19:15] == '0)))) begin
            fuse = 1'b1;
            kind = FUSE_CMP_BRANCH;
          end

          if (fuse) begin
            second_half[(i+1)%DECODE_WIDTH] = 1'b1;
            op.insn2 = d2_slots[(i+1)%DECODE_WIDTH].raw;
            op.f.rvc2 = d2_slots[(i+1)%DECODE_WIDTH].rvc;
            op.f.fuse = kind;
            exit = d2_slots[(i+1)%DECODE_WIDTH].exit;
            exit_target = slot_target[(i+1)%DECODE_WIDTH];
            end_ftq = d2_slots[(i+1)%DECODE_WIDTH].ftq;
            end_offset = d2_slots[(i+1)%DECODE_WIDTH].end_offset;
            end_straddle = d2_slots[(i+1)%DECODE_WIDTH].end_second &&
                !d2_slots[(i+1)%DECODE_WIDTH].start_second;
            length = length + (d2_slots[(i+1)%DECODE_WIDTH].rvc ? 32'd2 : 32'd4);
            unique case (kind)
              FUSE_LUI_ADDI: begin
                op.f.imm = combined[31:0];
              end
              FUSE_AUIPC_JALR: begin
                op.f.fu      = FU_BRANCH;
                op.f.br_cond = BR_JAL;
                op.f.imm     = combined[31:0];
                op.f.op      = '0;
                op.rs1_valid = 1'b0;
                op.rd_valid  = single[(i+1)%DECODE_WIDTH].rd_valid;
              end
              FUSE_SHIFT_ADD: begin
                op.f.op = op_t'((shift_amount == 5'd1) ? ALU_SH1ADD :
                    (shift_amount == 5'd2) ? ALU_SH2ADD : ALU_SH3ADD);
                op.f.imm = '0;
                op.rs2 = add_other;
                op.rs2_valid = 1'b1;
              end
              default: begin
                op.f.fu        = FU_BRANCH;
                op.f.br_cond   = (second_insn[14:12] == 3'b000) ? BR_CMP_EQZ : BR_CMP_NEZ;
                op.f.br_offset = single[(i+1)%DECODE_WIDTH].f.br_offset + 21'd4;
              end
            endcase
          end
        end

        // zero idioms and nops
        if (!fuse && decodable[i]) begin
          first_insn = expanded[i];
          if (op.rd_valid && (op.f.fu == FU_ALU) && (
              ((first_insn[6:0] == 7'b0010011) && (first_insn[14:12] == 3'b000) &&
               (first_insn[19:15] == '0) && (first_insn[31:20] == '0)) ||
              ((first_insn[6:0] == 7'b0110011) && (first_insn[19:15] == first_insn[24:20]) &&
               ((first_insn[31:25] == 7'b0100000) && (first_insn[14:12] == 3'b000) ||
                (first_insn[31:25] == 7'b0000000) && (first_insn[14:12] == 3'b100))) ||
              ((first_insn[6:0] == 7'b0110011) && (first_insn[19:15] == '0) &&
               (first_insn[24:20] == '0) && (
               (first_insn[31:25] == 7'b0000000) && (first_insn[14:12] == 3'b000) ||
               (first_insn[31:25] == 7'b0000000) && (first_insn[14:12] == 3'b110) ||
               (first_insn[31:25] == 7'b0000000) && (first_insn[14:12] == 3'b001) ||
               (first_insn[31:25] == 7'b0000000) && (first_insn[14:12] == 3'b101) ||
               (first_insn[31:25] == 7'b0100000) && (first_insn[14:12] == 3'b101))))) begin
            op.f.zero_idiom = 1'b1;
            op.rs1_valid    = 1'b0;
            op.rs2_valid    = 1'b0;
          end
          if (!op.rd_valid && ((op.f.fu == FU_ALU) || (op.f.fu == FU_MUL) ||
                               (op.f.fu == FU_DIV))) begin
            op.f.fu      = FU_NONE;
            op.rs1_valid = 1'b0;
            op.rs2_valid = 1'b0;
          end
        end

        // targets and prediction
        fall_through = (op.f.fuse != FUSE_NONE) ? pair_next[i] : single_next[i];
        target = (op.f.fuse == FUSE_AUIPC_JALR) ? pair_target[i] : jump_target[i];
        rd_link  = (op.rd == RegRa) || (op.rd == RegT0);
        rs1_link = (op.rs1 == RegRa) || (op.rs1 == RegT0);

        op.pred.ftq    = end_ftq;
        op.pred.target = fall_through;
        if (d2_slots[i].cut) begin
          // refetch the instruction the predictor split
          redirect       = 1'b1;
          redirect_pc    = slot_pc[i];
          redirect_ftq   = end_ftq;
          redirect_taken = 1'b0;
          redirect_link  = link_next[i];
          stop_after     = 1'b1;
        end else begin
          merged_valid[i] = 1'b1;
          if (op.f.fu == FU_BRANCH && op.f.br_cond == BR_JAL) begin
            op.pred.taken  = 1'b1;
            op.pred.target = target;
            if (!exit || (exit_target != target)) begin
              redirect          = 1'b1;
              redirect_pc       = target;
              redirect_ftq      = end_ftq;
              redirect_taken    = 1'b1;
              redirect_straddle = end_straddle;
              redirect_call     = op.rd_valid && rd_link;
              redirect_link     = fall_through;
              stop_after        = 1'b1;
            end
          end else if (op.f.fu == FU_BRANCH) begin
            op.pred.taken    = exit;
            op.pred.target   = exit ? exit_target : fall_through;
            merged_record[i] = 1'b1;
            merged_offset[i] = end_straddle ? '1 : end_offset;
            merged_straddle[i] = end_straddle;
            if (op.f.br_cond == BR_JALR) begin
              merged_jalr[i]   = 1'b1;
              merged_call[i]   = op.rd_valid && rd_link;
              merged_return[i] = rs1_link && !(op.rd_valid && rd_link);
            end
            stop_after = 1'b1;
          end else if (exit && !d2_slots[i].fault.valid) begin
            // predicted taken at an instruction that never jumps
            redirect          = 1'b1;
            redirect_pc       = fall_through;
            redirect_ftq      = end_ftq;
            redirect_taken    = 1'b0;
            redirect_straddle = end_straddle;
            redirect_link     = fall_through;
            stop_after        = 1'b1;
          end
        end
        merged[i] = op;
      end
    end
  end

  // close up the holes left by fused pairs
  always_comb begin
    int count;
    packed_ops      = '0;
    packed_valid    = '0;
    packed_record   = '0;
    packed_jalr     = '0;
    packed_call     = '0;
    packed_return   = '0;
    packed_offset   = '0;
    packed_straddle = '0;
    count           = 0;
    for (int i = 0; i < DECODE_WIDTH; i++) begin
      if (merged_valid[i]) begin
        packed_ops[count]      = merged[i];
        packed_valid[count]    = 1'b1;
        packed_record[count]   = merged_record[i];
        packed_jalr[count]     = merged_jalr[i];
        packed_call[count]     = merged_call[i];
        packed_return[count]   = merged_return[i];
        packed_offset[count]   = merged_offset[i];
        packed_straddle[count] = merged_straddle[i];
        count                  = count + 1;
      end
    end
  end

  // flow control
  assign output_free = !(|out_valid) || (macro.ready && out_offered);
  assign d2_free     = !d2_valid || output_free;
  assign d2_advance  = !kill && d2_free;
  // A redirect found in d2 clears the aligner and the skid in every cycle that it waits there,
  // because all they hold is younger. From the second such cycle the aligner takes no packet.
  assign d1_advance  = !kill && !redirect_pending && !skid_valid;
  assign d1_pushed   = d1_advance && (d1_slots[0].valid || d1_release_valid);

  // output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else if (kill) begin
      out_valid <= '0;
    end else if (output_free) begin
      out_valid <= d2_valid ? packed_valid : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (output_free && d2_valid) begin
      out_ops    <= packed_ops;
      out_record <= packed_record;
      out_jalr   <= packed_jalr;
      out_call   <= packed_call;
      out_return <= packed_return;
      out_offset <= packed_offset;
      out_straddle <= packed_straddle;
    end
  end

  // a group with a branch record is offered to rename only while the record queue has room, and
  // the record is taken in the cycle that rename takes the group
  assign out_offered = !(|(out_valid & out_record)) || predict.record_ready[0];

  always_comb begin
    for (int i = 0; i < DECODE_WIDTH; i++) begin
      predict.record_valid[i]  = out_valid[i] && out_record[i] && macro.ready && out_offered && !kill;
      predict.record_jalr[i] = out_jalr[i];
      predict.record_call[i] = out_call[i];
      predict.record_return[i] = out_return[i];
      // the first block of a straddling branch is the one before its last halfword's block
      predict.record_ftq[i] = out_ops[i].pred.ftq - ftq_idx_t'(out_straddle[i]);
      predict.record_offset[i] = out_offset[i];
      predict.record_straddle[i] = out_straddle[i];
      macro.op[i] = out_ops[i];
      macro.op[i].pred.brq_valid = out_record[i];
      macro.op[i].pred.brq = predict.record_idx[i];
    end
  end

  assign macro.valid = out_offered ? out_valid : '0;
  assign macro.record_wait = !out_offered;

  // redirect and block release toward fetch
  // a block leaves the queue with the group that finished it, once rename takes that group, so
  // its entry still holds the repair state when the group's branch record is made
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      redirect_pending <= 1'b0;
      redirect_held    <= 1'b0;
      out_release      <= 1'b0;
    end else if (kill) begin
      redirect_pending <= 1'b0;
      redirect_held    <= 1'b0;
      out_release      <= 1'b0;
    end else begin
      redirect_pending <= d2_valid && d2_advance && redirect;
      redirect_held    <= redirect && !d2_free;
      if (output_free) out_release <= d2_valid && (d2_release_valid || redirect);
    end
  end

  assign predict.release_valid = out_release && output_free && !kill;

  // the redirect fields follow d2 and are read only in the cycle after its group leaves
  always_ff @(posedge clk) begin
    if (d2_valid) begin
      predict.redirect_pc    <= redirect_pc;
      predict.redirect_ftq   <= redirect_ftq;
      predict.redirect_taken <= redirect_taken;
      predict.redirect_straddle <= redirect_straddle;
      predict.redirect_call  <= redirect_call;
      predict.redirect_link  <= redirect_link;
    end
    if (output_free && d2_valid) begin
      predict.release_ftq        <= redirect ? redirect_ftq : d2_release_ftq;
      predict.release_has_branch <= redirect ? 1'b1 : d2_release_has_branch;
    end
  end

  assign predict.redirect_valid  = redirect_pending;
  assign predict.redirect_return = 1'b0;

endmodule
