module dgf_intex_alu
  import dgf_pkg::*;
(
    input  alu_op_e op,
    input  xlen_t   a,
    input  xlen_t   b,
    input  xlen_t   pc,
    output xlen_t   result
);

  localparam int WordW = 32;

  typedef logic [WordW-1:0] word_t;

  // leading zeros by a tree of pairs, because a priority loop maps to a chain. A block's
  // count equals its width only when the whole block is zero.
  function automatic logic [6:0] count_leading(xlen_t value);
    logic [XLEN-1:0][6:0] count;
    logic [6:0] half;
    for (int i = 0; i < XLEN; i++) count[i] = {6'd0, !value[XLEN-1-i]};
    for (int level = 1; level <= 6; level++) begin
      half = 7'd1 << (level - 1);
      for (int i = 0; i < (XLEN >> level); i++) begin
        if (count[2*i] != half) count[i] = count[2*i];
        else if (count[2*i+1] == half) count[i] = half << 1;
        else count[i] = half | count[2*i+1];
      end
    end
    return count[0];
  endfunction

  function automatic logic [6:0] count_ones(xlen_t value);
    logic [6:0] count;
    count = '0;
    for (int i = 0; i < XLEN; i++) count += 7'(value[i]);
    return count;
  endfunction

  function automatic xlen_t reverse(xlen_t value);
    xlen_t r;
    for (int i = 0; i < XLEN; i++) r[i] = value[XLEN-1-i];
    return r;
  endfunction

  function automatic xlen_t sext_word(word_t w);
    return {{WordW{w[WordW-1]}}, w};
  endfunction

  xlen_t sum;
  logic less_signed;
  logic less_unsigned;
  xlen_t a_low_zext;
  xlen_t a_word_twice;
  xlen_t zeros_in;
  logic [6:0] zeros;
  logic [6:0] funnel_amount;
  // only the low half of the funnel is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*XLEN-1:0] funnel_out;
  /* verilator lint_on UNUSEDSIGNAL */
  xlen_t shifted;

  assign a_low_zext   = {32'd0, a[WordW-1:0]};
  assign a_word_twice = {a[WordW-1:0], a[WordW-1:0]};

  // one carry-select adder serves add, subtract, auipc and the zba forms
  xlen_t adder_a;
  xlen_t adder_b;
  logic carry_in;
  xlen_t adder_sum;

  // the op decodes are flat one-hot selects, so they sit beside the operand wires rather
  // than in a chain ahead of them
  logic use_pc;
  logic low_word;
  logic [1:0] scale;

  always_comb begin
    xlen_t base;
    use_pc = op == ALU_AUIPC;
    low_word = op inside {ALU_ADDUW, ALU_SH1ADDUW, ALU_SH2ADDUW, ALU_SH3ADDUW};
    scale[0] = op inside {ALU_SH1ADD, ALU_SH3ADD, ALU_SH1ADDUW, ALU_SH3ADDUW};
    scale[1] = op inside {ALU_SH2ADD, ALU_SH3ADD, ALU_SH2ADDUW, ALU_SH3ADDUW};
    base = low_word ? a_low_zext : a;
    adder_a = use_pc ? pc : base << scale;
    carry_in = op == ALU_SUB || op == ALU_SUBW;
    adder_b = carry_in ? ~b : b;
  end

  // the carry out is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  dgf_intex_prefix_adder #(
      .WIDTH(XLEN)
  ) u_adder (
      .a        (adder_a),
      .b        (adder_b),
      .carry_in (carry_in),
      .sum      (adder_sum),
      .carry_out()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // one funnel shifter serves every shift and rotate: a left shift by s is a right shift
  // of {a, 0} by 64 - s, taken as one fixed step folded into the input and then 63 - s
  typedef enum int {
    FUNNEL_SRL,
    FUNNEL_SRA,
    FUNNEL_ROR,
    FUNNEL_SRLW,
    FUNNEL_SRAW,
    FUNNEL_RORW,
    FUNNEL_ROLW,
    FUNNEL_SLL,
    FUNNEL_ROL,
    FUNNEL_SLLIUW,
    FUNNELS
  } funnel_e;

  logic [FUNNELS-1:0] funnel_take;
  logic [FUNNELS-1:0][2*XLEN-1:0] funnel_choice;
  logic shift_left;
  logic shift_word;

  always_comb begin
    funnel_take = '0;
    case (op)
      ALU_SRA: funnel_take[FUNNEL_SRA] = 1'b1;
      ALU_ROR: funnel_take[FUNNEL_ROR] = 1'b1;
      ALU_SRLW: funnel_take[FUNNEL_SRLW] = 1'b1;
      ALU_SRAW: funnel_take[FUNNEL_SRAW] = 1'b1;
      ALU_RORW: funnel_take[FUNNEL_RORW] = 1'b1;
      ALU_ROLW: funnel_take[FUNNEL_ROLW] = 1'b1;
      ALU_SLL, ALU_SLLW: funnel_take[FUNNEL_SLL] = 1'b1;
      ALU_ROL: funnel_take[FUNNEL_ROL] = 1'b1;
      ALU_SLLIUW: funnel_take[FUNNEL_SLLIUW] = 1'b1;
      default: funnel_take[FUNNEL_SRL] = 1'b1;
    endcase
    shift_left = op inside {ALU_SLL, ALU_SLLW, ALU_ROL, ALU_ROLW, ALU_SLLIUW};
    shift_word = op inside {ALU_SLLW, ALU_SRLW, ALU_SRAW, ALU_ROLW, ALU_RORW};
  end

  always_comb begin
    funnel_choice[FUNNEL_SRL] = {{XLEN{1'b0}}, a};
    funnel_choice[FUNNEL_SRA] = {{XLEN{a[XLEN-1]}}, a};
    funnel_choice[FUNNEL_ROR] = {a, a};
    funnel_choice[FUNNEL_SRLW] = {{XLEN{1'b0}}, a_low_zext};
    funnel_choice[FUNNEL_SRAW] = {{XLEN{a[WordW-1]}}, sext_word(a[WordW-1:0])};
    funnel_choice[FUNNEL_RORW] = {{XLEN{1'b0}}, a_word_twice};
    funnel_choice[FUNNEL_ROLW] = {a_word_twice, a_word_twice} >> 1;
    funnel_choice[FUNNEL_SLL] = {a, {XLEN{1'b0}}} >> 1;
    funnel_choice[FUNNEL_ROL] = {a, a} >> 1;
    funnel_choice[FUNNEL_SLLIUW] = {a_low_zext, {XLEN{1'b0}}} >> 1;
  end

  // a left word shift by s is a right shift by 63 - s with bit 5 set
  always_comb begin
    logic [2*XLEN-1:0] funnel_in;
    funnel_in = '0;
    for (int k = 0; k < FUNNELS; k++) funnel_in |= funnel_take[k] ? funnel_choice[k] : '0;
    funnel_amount[4:0] = shift_left ? ~b[4:0] : b[4:0];
    funnel_amount[5] = shift_word ? shift_left : (shift_left ? ~b[5] : b[5]);
    funnel_amount[6] = 1'b0;
    funnel_out = funnel_in >> funnel_amount;
    shifted = funnel_out[XLEN-1:0];
  end

  assign sum = adder_sum;

  dgf_intex_compare u_compare (
      .a            (a),
      .b            (b),
      .less_signed  (less_signed),
      .less_unsigned(less_unsigned)
  );

  always_comb begin
    xlen_t reversed;

    // trailing zeros are leading zeros of the reversed operand, and a word
    // count stops at bit 32 on a field of ones
    reversed = reverse(a);
    zeros_in = (op == ALU_CTZ || op == ALU_CTZW) ? reversed : a;
    if (op == ALU_CLZW) zeros_in = {a[WordW-1:0], 32'hffff_ffff};
    if (op == ALU_CTZW) zeros_in = {reversed[XLEN-1:WordW], 32'hffff_ffff};
    zeros = count_leading(zeros_in);
  end

  // every op picks one result group, decoded in parallel, so the select is an and-or
  // rather than a priority chain behind the op decode
  typedef enum int {
    RES_SUM,
    RES_SUM_WORD,
    RES_SHIFT,
    RES_SHIFT_WORD,
    RES_SLT,
    RES_SLTU,
    RES_XOR,
    RES_OR,
    RES_AND,
    RES_ANDN,
    RES_ORN,
    RES_XNOR,
    RES_ZEROS,
    RES_CPOP,
    RES_CPOP_WORD,
    RES_MAX,
    RES_MAXU,
    RES_MIN,
    RES_MINU,
    RES_SEXTB,
    RES_SEXTH,
    RES_ZEXTH,
    RES_ORCB,
    RES_REV8,
    RESULTS
  } result_e;

  logic  [RESULTS-1:0] take;
  xlen_t [RESULTS-1:0] candidate;

  always_comb begin
    take = '0;
    case (op)
      ALU_SLL, ALU_ROL, ALU_ROR, ALU_SLLIUW, ALU_SRL, ALU_SRA: take[RES_SHIFT] = 1'b1;
      ALU_SLLW, ALU_SRLW, ALU_SRAW, ALU_ROLW, ALU_RORW: take[RES_SHIFT_WORD] = 1'b1;
      ALU_ADDW, ALU_SUBW: take[RES_SUM_WORD] = 1'b1;
      ALU_SLT: take[RES_SLT] = 1'b1;
      ALU_SLTU: take[RES_SLTU] = 1'b1;
      ALU_XOR: take[RES_XOR] = 1'b1;
      ALU_OR: take[RES_OR] = 1'b1;
      ALU_AND: take[RES_AND] = 1'b1;
      ALU_ANDN: take[RES_ANDN] = 1'b1;
      ALU_ORN: take[RES_ORN] = 1'b1;
      ALU_XNOR: take[RES_XNOR] = 1'b1;
      ALU_CLZ, ALU_CLZW, ALU_CTZ, ALU_CTZW: take[RES_ZEROS] = 1'b1;
      ALU_CPOP: take[RES_CPOP] = 1'b1;
      ALU_CPOPW: take[RES_CPOP_WORD] = 1'b1;
      ALU_MAX: take[RES_MAX] = 1'b1;
      ALU_MAXU: take[RES_MAXU] = 1'b1;
      ALU_MIN: take[RES_MIN] = 1'b1;
      ALU_MINU: take[RES_MINU] = 1'b1;
      ALU_SEXTB: take[RES_SEXTB] = 1'b1;
      ALU_SEXTH: take[RES_SEXTH] = 1'b1;
      ALU_ZEXTH: take[RES_ZEXTH] = 1'b1;
      ALU_ORCB: take[RES_ORCB] = 1'b1;
      ALU_REV8: take[RES_REV8] = 1'b1;
      default: take[RES_SUM] = 1'b1;
    endcase
  end

  always_comb begin
    candidate[RES_SUM] = sum;
    candidate[RES_SUM_WORD] = sext_word(sum[WordW-1:0]);
    candidate[RES_SHIFT] = shifted;
    candidate[RES_SHIFT_WORD] = sext_word(shifted[WordW-1:0]);
    candidate[RES_SLT] = {63'd0, less_signed};
    candidate[RES_SLTU] = {63'd0, less_unsigned};
    candidate[RES_XOR] = a ^ b;
    candidate[RES_OR] = a | b;
    candidate[RES_AND] = a & b;
    candidate[RES_ANDN] = a & ~b;
    candidate[RES_ORN] = a | ~b;
    candidate[RES_XNOR] = ~(a ^ b);
    candidate[RES_ZEROS] = {57'd0, zeros};
    candidate[RES_CPOP] = {57'd0, count_ones(a)};
    candidate[RES_CPOP_WORD] = {57'd0, count_ones(a_low_zext)};
    candidate[RES_MAX] = less_signed ? b : a;
    candidate[RES_MAXU] = less_unsigned ? b : a;
    candidate[RES_MIN] = less_signed ? a : b;
    candidate[RES_MINU] = less_unsigned ? a : b;
    candidate[RES_SEXTB] = {{56{a[7]}}, a[7:0]};
    candidate[RES_SEXTH] = {{48{a[15]}}, a[15:0]};
    candidate[RES_ZEXTH] = {48'd0, a[15:0]};
    for (int i = 0; i < XLEN / 8; i++) begin
      candidate[RES_ORCB][i*8+:8] = {8{|a[i*8+:8]}};
      candidate[RES_REV8][i*8+:8] = a[(XLEN/8-1-i)*8+:8];
    end
  end

  always_comb begin
    result = '0;
    for (int k = 0; k < RESULTS; k++) result |= take[k] ? candidate[k] : '0;
  end

endmodule
