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

  function automatic logic [6:0] count_leading(xlen_t value);
    logic [6:0] count;
    logic found;
    count = 7'd64;
    found = 1'b0;
    for (int i = XLEN - 1; i >= 0; i--) begin
      if (value[i] && !found) begin
        count = 7'(XLEN - 1 - i);
        found = 1'b1;
      end
    end
    return count;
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
  xlen_t funnel_high;
  xlen_t funnel_low;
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
  logic  carry_in;
  xlen_t adder_sum;

  always_comb begin
    adder_a = a;
    case (op)
      ALU_AUIPC: adder_a = pc;
      ALU_SH1ADD: adder_a = a << 1;
      ALU_SH2ADD: adder_a = a << 2;
      ALU_SH3ADD: adder_a = a << 3;
      ALU_ADDUW: adder_a = a_low_zext;
      ALU_SH1ADDUW: adder_a = a_low_zext << 1;
      ALU_SH2ADDUW: adder_a = a_low_zext << 2;
      ALU_SH3ADDUW: adder_a = a_low_zext << 3;
      default: ;
    endcase
    carry_in = op == ALU_SUB || op == ALU_SUBW;
    adder_b  = carry_in ? ~b : b;
  end

  // the carry out is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  dgf_intex_adder #(
      .WIDTH (XLEN),
      .CHUNKS(4)
  ) u_adder (
      .a        (adder_a),
      .b        (adder_b),
      .carry_in (carry_in),
      .sum      (adder_sum),
      .carry_out()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // one funnel shifter serves every shift and rotate: a left shift by s is
  // a right shift of {a, 0} by 64 - s
  always_comb begin
    logic [6:0] amount;
    logic [6:0] word_amount;
    logic left;
    logic [2*XLEN-1:0] funnel_in;
    left = 1'b0;
    amount = {1'b0, b[5:0]};
    word_amount = {2'b0, b[4:0]};
    funnel_high = '0;
    funnel_low = a;
    funnel_amount = amount;
    case (op)
      ALU_SRA: funnel_high = {XLEN{a[XLEN-1]}};
      ALU_ROR: funnel_high = a;
      ALU_SRLW: begin
        funnel_low = a_low_zext;
        funnel_amount = word_amount;
      end
      ALU_SRAW: begin
        funnel_high = {XLEN{a[WordW-1]}};
        funnel_low = sext_word(a[WordW-1:0]);
        funnel_amount = word_amount;
      end
      ALU_RORW: begin
        funnel_low = a_word_twice;
        funnel_amount = word_amount;
      end
      ALU_ROLW: begin
        funnel_high = a_word_twice;
        funnel_low = a_word_twice;
        left = 1'b1;
        funnel_amount = {2'b0, ~b[4:0]} + 7'd32;
      end
      ALU_SLL, ALU_ROL: begin
        funnel_high = a;
        funnel_low = (op == ALU_ROL) ? a : '0;
        left = 1'b1;
        funnel_amount = {1'b0, ~b[5:0]};
      end
      ALU_SLLW: begin
        funnel_high = a;
        funnel_low = '0;
        left = 1'b1;
        funnel_amount = {2'b0, ~b[4:0]} + 7'd32;
      end
      ALU_SLLIUW: begin
        funnel_high = a_low_zext;
        funnel_low = '0;
        left = 1'b1;
        funnel_amount = {1'b0, ~b[5:0]};
      end
      default: ;
    endcase
    // a left shift by s is a right shift by 64 - s, taken as one fixed step
    // and then 63 - s so no subtract sits in front of the shifter
    funnel_in = {funnel_high, funnel_low};
    if (left) funnel_in = funnel_in >> 1;
    funnel_out = funnel_in >> funnel_amount;
    shifted = funnel_out[XLEN-1:0];
  end

  assign sum = adder_sum;

  always_comb begin
    xlen_t reversed;
    less_signed = $signed(a) < $signed(b);
    less_unsigned = a < b;

    // trailing zeros are leading zeros of the reversed operand, and a word
    // count stops at bit 32 on a field of ones
    reversed = reverse(a);
    zeros_in = (op == ALU_CTZ || op == ALU_CTZW) ? reversed : a;
    if (op == ALU_CLZW) zeros_in = {a[WordW-1:0], 32'hffff_ffff};
    if (op == ALU_CTZW) zeros_in = {reversed[XLEN-1:WordW], 32'hffff_ffff};
    zeros = count_leading(zeros_in);

    case (op)
      ALU_ADD: result = sum;
      ALU_SUB: result = sum;
      ALU_SLL, ALU_ROL, ALU_ROR, ALU_SLLIUW: result = shifted;
      ALU_SLT: result = {63'd0, less_signed};
      ALU_SLTU: result = {63'd0, less_unsigned};
      ALU_XOR: result = a ^ b;
      ALU_SRL, ALU_SRA: result = shifted;
      ALU_OR: result = a | b;
      ALU_AND: result = a & b;
      ALU_ADDW: result = sext_word(sum[WordW-1:0]);
      ALU_SUBW: result = sext_word(sum[WordW-1:0]);
      ALU_SLLW, ALU_SRLW, ALU_SRAW, ALU_ROLW, ALU_RORW: result = sext_word(shifted[WordW-1:0]);
      ALU_AUIPC: result = sum;
      ALU_SH1ADD, ALU_SH2ADD, ALU_SH3ADD: result = sum;
      ALU_ADDUW, ALU_SH1ADDUW, ALU_SH2ADDUW, ALU_SH3ADDUW: result = sum;
      ALU_ANDN: result = a & ~b;
      ALU_ORN: result = a | ~b;
      ALU_XNOR: result = ~(a ^ b);
      ALU_CLZ, ALU_CLZW, ALU_CTZ, ALU_CTZW: result = {57'd0, zeros};
      ALU_CPOP: result = {57'd0, count_ones(a)};
      ALU_CPOPW: result = {57'd0, count_ones(a_low_zext)};
      ALU_MAX: result = less_signed ? b : a;
      ALU_MAXU: result = less_unsigned ? b : a;
      ALU_MIN: result = less_signed ? a : b;
      ALU_MINU: result = less_unsigned ? a : b;
      ALU_SEXTB: result = {{56{a[7]}}, a[7:0]};
      ALU_SEXTH: result = {{48{a[15]}}, a[15:0]};
      ALU_ZEXTH: result = {48'd0, a[15:0]};
      ALU_ORCB: begin
        for (int i = 0; i < XLEN / 8; i++) result[i*8+:8] = {8{|a[i*8+:8]}};
      end
      ALU_REV8: begin
        for (int i = 0; i < XLEN / 8; i++) result[i*8+:8] = a[(XLEN/8-1-i)*8+:8];
      end
      default: result = sum;
    endcase
  end

endmodule
