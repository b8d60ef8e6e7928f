module dgf_intex_alu
  import dgf_pkg::*;
(
    input  alu_op_e op,
    input  xlen_t   a,
    input  xlen_t   b,
    input  logic [5:0] amount,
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

  function automatic word_t reverse_word(word_t value);
    word_t r;
    for (int i = 0; i < WordW; i++) r[i] = value[WordW-1-i];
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
  // only the low half of each funnel is used
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*XLEN-1:0] wide_out;
  logic [2*WordW-1:0] word_out;
  /* verilator lint_on UNUSEDSIGNAL */
  xlen_t shifted;
  word_t shifted_word;

  assign a_low_zext   = {32'd0, a[WordW-1:0]};
  assign a_word_twice = {a[WordW-1:0], a[WordW-1:0]};

  // one adder serves add, subtract, auipc and the zba forms
  xlen_t adder_a;
  xlen_t adder_sum;

  // The op decodes are flat one-hot selects, so they sit beside the operand wires rather
  // than in a chain ahead of them. Each scaled copy of the first operand has one select for
  // its low 32 bits, taken by both forms, and one for the rest, taken by the doubleword form.
  // A subtract adds the second operand to the inverted first and inverts the sum, so the
  // second operand enters the adder with no gate and the subtract decode has time to spread.
  logic use_pc;
  logic subtract;
  logic [3:0] scale_low;
  logic [3:0] scale_high;

  always_comb begin
    use_pc = op == ALU_AUIPC;
    subtract = op == ALU_SUB || op == ALU_SUBW;
    scale_high[0] = !(op inside {ALU_AUIPC, ALU_SUB, ALU_SUBW, ALU_ADDUW, ALU_SH1ADD, ALU_SH2ADD,
                                 ALU_SH3ADD, ALU_SH1ADDUW, ALU_SH2ADDUW, ALU_SH3ADDUW});
    scale_high[1] = op == ALU_SH1ADD;
    scale_high[2] = op == ALU_SH2ADD;
    scale_high[3] = op == ALU_SH3ADD;
    scale_low[0] = scale_high[0] || op == ALU_ADDUW;
    scale_low[1] = op inside {ALU_SH1ADD, ALU_SH1ADDUW};
    scale_low[2] = op inside {ALU_SH2ADD, ALU_SH2ADDUW};
    scale_low[3] = op inside {ALU_SH3ADD, ALU_SH3ADDUW};
    adder_a = (use_pc ? pc : '0) | (subtract ? ~a : '0);
    for (int k = 0; k < 4; k++) begin
      for (int i = k; i < XLEN; i++) begin
        adder_a[i] |= a[i-k] & ((i < WordW + k) ? scale_low[k] : scale_high[k]);
      end
    end
  end

  // the carry out is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  dgf_intex_prefix_adder #(
      .WIDTH(XLEN)
  ) u_adder (
      .a        (adder_a),
      .b        (b),
      .carry_in (1'b0),
      .sum      (adder_sum),
      .carry_out()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Two funnel shifters, one for the doubleword forms and one for the word forms, shift
  // right by the operand's own amount. A left shift or rotate enters reversed and leaves
  // reversed in the result select, so no op decode sits on the amount.
  typedef enum int {
    WIDE_SRL,
    WIDE_SRA,
    WIDE_ROR,
    WIDE_SLL,
    WIDE_ROL,
    WIDE_SLLIUW,
    WIDES
  } wide_e;

  typedef enum int {
    WORD_SRLW,
    WORD_SRAW,
    WORD_RORW,
    WORD_SLLW,
    WORD_ROLW,
    WORDS
  } word_e;

  logic [WIDES-1:0] wide_take;
  logic [WIDES-1:0][2*XLEN-1:0] wide_choice;
  logic [WORDS-1:0] word_take;
  logic [WORDS-1:0][2*WordW-1:0] word_choice;

  always_comb begin
    wide_take = '0;
    word_take = '0;
    case (op)
      ALU_SRL: wide_take[WIDE_SRL] = 1'b1;
      ALU_SRA: wide_take[WIDE_SRA] = 1'b1;
      ALU_ROR: wide_take[WIDE_ROR] = 1'b1;
      ALU_SLL: wide_take[WIDE_SLL] = 1'b1;
      ALU_ROL: wide_take[WIDE_ROL] = 1'b1;
      ALU_SLLIUW: wide_take[WIDE_SLLIUW] = 1'b1;
      ALU_SRLW: word_take[WORD_SRLW] = 1'b1;
      ALU_SRAW: word_take[WORD_SRAW] = 1'b1;
      ALU_RORW: word_take[WORD_RORW] = 1'b1;
      ALU_SLLW: word_take[WORD_SLLW] = 1'b1;
      ALU_ROLW: word_take[WORD_ROLW] = 1'b1;
      default: ;
    endcase
  end

  always_comb begin
    xlen_t a_reversed;
    xlen_t a_low_reversed;
    word_t word_reversed;
    a_reversed = reverse(a);
    a_low_reversed = reverse(a_low_zext);
    word_reversed = reverse_word(a[WordW-1:0]);
    wide_choice[WIDE_SRL] = {{XLEN{1'b0}}, a};
    wide_choice[WIDE_SRA] = {{XLEN{a[XLEN-1]}}, a};
    wide_choice[WIDE_ROR] = {a, a};
    wide_choice[WIDE_SLL] = {{XLEN{1'b0}}, a_reversed};
    wide_choice[WIDE_ROL] = {a_reversed, a_reversed};
    wide_choice[WIDE_SLLIUW] = {{XLEN{1'b0}}, a_low_reversed};
    word_choice[WORD_SRLW] = {{WordW{1'b0}}, a[WordW-1:0]};
    word_choice[WORD_SRAW] = {{WordW{a[WordW-1]}}, a[WordW-1:0]};
    word_choice[WORD_RORW] = a_word_twice;
    word_choice[WORD_SLLW] = {{WordW{1'b0}}, word_reversed};
    word_choice[WORD_ROLW] = {word_reversed, word_reversed};
  end

  always_comb begin
    logic [2*XLEN-1:0] wide_in;
    logic [2*WordW-1:0] word_in;
    wide_in = '0;
    word_in = '0;
    for (int k = 0; k < WIDES; k++) wide_in |= wide_take[k] ? wide_choice[k] : '0;
    for (int k = 0; k < WORDS; k++) word_in |= word_take[k] ? word_choice[k] : '0;
    wide_out = wide_in >> amount;
    word_out = word_in >> amount[4:0];
    shifted = wide_out[XLEN-1:0];
    shifted_word = word_out[WordW-1:0];
  end

  assign sum = adder_sum ^ {XLEN{subtract}};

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
    RES_SHIFT_LEFT,
    RES_SHIFT_WORD,
    RES_SHIFT_WORD_LEFT,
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
      ALU_ROR, ALU_SRL, ALU_SRA: take[RES_SHIFT] = 1'b1;
      ALU_SLL, ALU_ROL, ALU_SLLIUW: take[RES_SHIFT_LEFT] = 1'b1;
      ALU_SRLW, ALU_SRAW, ALU_RORW: take[RES_SHIFT_WORD] = 1'b1;
      ALU_SLLW, ALU_ROLW: take[RES_SHIFT_WORD_LEFT] = 1'b1;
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
    candidate[RES_SHIFT_LEFT] = reverse(shifted);
    candidate[RES_SHIFT_WORD] = sext_word(shifted_word);
    candidate[RES_SHIFT_WORD_LEFT] = sext_word(reverse_word(shifted_word));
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
