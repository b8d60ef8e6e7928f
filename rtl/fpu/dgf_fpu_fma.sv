module dgf_fpu_fma
  import dgf_pkg::*;
  import dgf_fpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           in_valid,
    input fpu_tag_t       in_tag,
    input fp_op_e         in_op,
    input fp_fmt_e        in_fmt,
    input logic     [2:0] in_rm,
    input xlen_t          in_a,
    input xlen_t          in_b,
    input xlen_t          in_c,

    input logic   flush_valid,
    input logic   branch_valid,
    input logic   branch_mispredict,
    input brtag_t branch_tag,

    output logic           out_valid,
    output fpu_tag_t       out_tag,
    output xlen_t          out_data,
    output logic     [4:0] out_flags
);

  // the addend starts above the product and shifts right: its msb sits at
  // bit 163, the product fills bits 107:2 of the sum
  localparam int SumW = 165;
  localparam int AddendLsb = 111;
  localparam int ShiftMax = 170;
  localparam int ProductW = 2 * MANT_W;

  fpu_kill_t kill;

  assign kill = '{
          flush: flush_valid,
          branch: branch_valid,
          mispredict: branch_mispredict,
          tag: branch_tag
      };

  typedef struct packed {
    fp_fmt_e    fmt;
    logic [2:0] rm;
    logic       sign_product;
    logic       sign_addend;
    fp_exp_t    exp_top;
    logic       special;
    xlen_t      special_value;
    logic       invalid;
  } common_t;

  // stage 1: unpack, specials, product in carry-save form, alignment amount
  logic s1_valid;
  fpu_tag_t s1_tag;
  common_t s1;
  logic [MANT_W-1:0][ProductW-1:0] s1_rows;
  logic [ProductW-1:0] s1_product_sum;
  logic [ProductW-1:0] s1_product_carry;
  logic [MANT_W-1:0] s1_addend;

  // the alignment is worked out from the biased exponents for both formats at once, and the
  // format picks one at the end, because its decode fans out to every operand bit
  typedef struct packed {
    fp_exp_t shift;
    fp_exp_t product_exp;
    fp_exp_t addend_exp;
    logic    product_zero;
  } align_t;

  // each format reads only its own fields of the operands
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic align_t align_for(xlen_t raw_a, xlen_t raw_b, xlen_t raw_c, logic double,
                                       logic multiply_only);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [10:0] biased_a;
    logic [10:0] biased_b;
    logic [10:0] biased_c;
    logic zero_a;
    logic zero_b;
    fp_exp_t bias;
    align_t r;
    if (double) begin
      biased_a = raw_a[62:52];
      biased_b = raw_b[62:52];
      biased_c = raw_c[62:52];
      zero_a = raw_a[62:0] == '0;
      zero_b = raw_b[62:0] == '0;
      bias = fp_exp_t'(1023);
    end else begin
      biased_a = {3'd0, raw_a[30:23]};
      biased_b = {3'd0, raw_b[30:23]};
      biased_c = {3'd0, raw_c[30:23]};
      zero_a = raw_a[30:0] == '0;
      zero_b = raw_b[30:0] == '0;
      bias = fp_exp_t'(127);
    end
    if (biased_a == '0) biased_a = 11'd1;
    if (biased_b == '0) biased_b = 11'd1;
    if (biased_c == '0 || multiply_only) biased_c = 11'd1;
    r.shift = fp_exp_t'({3'd0, biased_a}) + fp_exp_t'({3'd0, biased_b}) -
        fp_exp_t'({3'd0, biased_c}) + (fp_exp_t'(57) - bias);
    r.product_exp = fp_exp_t'({3'd0, biased_a}) + fp_exp_t'({3'd0, biased_b}) +
        (fp_exp_t'(57) - bias - bias);
    r.addend_exp = fp_exp_t'({3'd0, biased_c}) - bias;
    r.product_zero = zero_a || zero_b;
    return r;
  endfunction

  align_t align_single;
  align_t align_double;

  assign align_single = align_for(in_a, in_b, in_c, 1'b0, in_op == FP_MUL);
  assign align_double = align_for(in_a, in_b, in_c, 1'b1, in_op == FP_MUL);

  always_comb begin
    // only the signs and class flags of the true unpack are read, and a zero addend needs no
    // flag of its own
    /* verilator lint_off UNUSEDSIGNAL */
    fp_value_t a;
    fp_value_t b;
    fp_value_t c;
    /* verilator lint_on UNUSEDSIGNAL */
    // the datapath reads a single as if it were boxed, to keep the box test off the
    // multiplier's inputs. A badly boxed operand is a nan, which makes the result special.
    /* verilator lint_off UNUSEDSIGNAL */
    fp_value_t a_data;
    fp_value_t b_data;
    fp_value_t c_data;
    /* verilator lint_on UNUSEDSIGNAL */
    logic multiply_only;
    logic negate_product;
    logic negate_addend;
    logic nan_in;
    logic snan_in;
    logic product_inf;
    logic inf_times_zero;
    logic inf_minus_inf;
    common_t d;

    a = unpack(in_a, in_fmt);
    b = unpack(in_b, in_fmt);
    c = unpack(in_c, in_fmt);
    a_data = unpack(boxed(in_a, in_fmt), in_fmt);
    b_data = unpack(boxed(in_b, in_fmt), in_fmt);
    c_data = unpack(boxed(in_c, in_fmt), in_fmt);
    multiply_only = in_op == FP_MUL;
    negate_product = in_op == FP_NMSUB || in_op == FP_NMADD;
    negate_addend = in_op == FP_MSUB || in_op == FP_NMADD;
    if (multiply_only) begin
      c = '0;
      c.zero = 1'b1;
      c.exp = emin(in_fmt);
      c_data = c;
    end

    d.fmt = in_fmt;
    d.rm = in_rm;
    d.sign_product = a.sign ^ b.sign ^ negate_product;
    // a plain multiply adds a zero of the product's own sign
    d.sign_addend = multiply_only ? d.sign_product : (c.sign ^ negate_addend);

    // specials
    nan_in = a.nan || b.nan || c.nan;
    snan_in = a.snan || b.snan || c.snan;
    inf_times_zero = (a.infinite && b.zero) || (a.zero && b.infinite);
    product_inf = (a.infinite || b.infinite) && !a.nan && !b.nan && !inf_times_zero;
    inf_minus_inf = product_inf && c.infinite && (d.sign_product != d.sign_addend);
    d.invalid = snan_in || inf_times_zero || inf_minus_inf;
    d.special = nan_in || inf_times_zero || product_inf || c.infinite;
    if (nan_in || d.invalid) d.special_value = canonical_nan(in_fmt);
    else if (product_inf) d.special_value = infinity(in_fmt, d.sign_product);
    else d.special_value = infinity(in_fmt, d.sign_addend);

    // the exponent of the top is picked in stage 2 with the alignment
    d.exp_top = '0;
    s1 = d;

    s1_addend = c_data.mant;
    for (int j = 0; j < MANT_W; j++) begin
      s1_rows[j] = b_data.mant[j] ? (ProductW'(a_data.mant) << j) : '0;
    end
    s1_valid = in_valid && !tag_killed(in_tag, kill);
  end

  // the product stays in carry-save form until stage 2
  dgf_fpu_csa_tree #(
      .WIDTH (ProductW),
      .INPUTS(MANT_W)
  ) u_product (
      .terms(s1_rows),
      .sum  (s1_product_sum),
      .carry(s1_product_carry)
  );

  // stage 2: product sum and addend alignment
  logic s2_valid_q;
  fpu_tag_t s2_tag_q;
  common_t s2_q;
  logic [ProductW-1:0] s2_product_sum_q;
  logic [ProductW-1:0] s2_product_carry_q;
  logic [MANT_W-1:0] s2_addend_q;
  align_t s2_align_q;

  assign s1_tag = tag_cleared(in_tag, kill);

  logic [2*MANT_W-1:0] s2_product;

  // the carry-save pair sums modulo the product width, so its carry out is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*MANT_W:0] s2_product_total;
  logic [2*MANT_W:0] s2_product_plus_one;
  /* verilator lint_on UNUSEDSIGNAL */

  dgf_fpu_adder #(
      .WIDTH(2 * MANT_W)
  ) u_product_sum (
      .a           (s2_product_sum_q),
      .b           (s2_product_carry_q),
      .sum         (s2_product_total),
      .sum_plus_one(s2_product_plus_one)
  );

  assign s2_product = s2_product_total[2*MANT_W-1:0];
  logic [SumW-2:0] s2_aligned;
  logic s2_sticky;
  common_t s2;

  // a zero product or a dominant addend pins the addend at the top. Any distance from
  // ShiftMax up leaves the addend wholly in the sticky bits, so eight bits drive the
  // shifter and the rest only clear its output.
  always_comb begin
    logic [SumW-2+ShiftMax:0] wide;
    logic dominant;
    logic far;
    logic [7:0] amount;
    dominant = s2_align_q.product_zero || s2_align_q.shift < 0;
    far = !dominant && (s2_align_q.shift[EXP_W-1:8] != '0);
    amount = dominant ? 8'd0 : s2_align_q.shift[7:0];
    wide = {s2_addend_q, (AddendLsb + ShiftMax)'(0)} >> amount;
    s2_aligned = far ? '0 : wide[SumW-2+ShiftMax:ShiftMax];
    s2_sticky = far ? (s2_addend_q != '0) : |wide[ShiftMax-1:0];
    s2 = s2_q;
    s2.exp_top = dominant ? s2_align_q.addend_exp : s2_align_q.product_exp;
  end

  // stage 3: add or subtract
  logic s3_valid_q;
  fpu_tag_t s3_tag_q;
  common_t s3_q;
  logic [2*MANT_W-1:0] s3_product_q;
  logic [SumW-2:0] s3_aligned_q;
  logic s3_sticky_q;

  logic [SumW-1:0] s3_sum;
  logic s3_sign;
  logic s3_zero;

  // one pair of adders serves every case. A subtraction adds the inverted product, and a
  // borrowed result is the inverse of the sum, or of the sum plus one when the addend has
  // bits lost below the window.
  always_comb begin
    logic [SumW-1:0] product;
    logic [SumW-1:0] addend;
    logic [SumW-1:0] operand;
    logic [SumW-1:0] plain;
    logic [SumW:0] plus_one;
    logic subtract;
    product = {57'd0, s3_product_q, 2'b00};
    addend = {1'b0, s3_aligned_q};
    subtract = s3_q.sign_product != s3_q.sign_addend;
    operand = subtract ? ~product : product;
    plain = addend + operand;
    plus_one = {1'b0, addend} + {1'b0, operand} + (SumW + 1)'(1);
    if (!subtract) begin
      s3_sum  = plain;
      s3_sign = s3_q.sign_addend;
    end else if (plus_one[SumW]) begin
      s3_sum  = plus_one[SumW-1:0];
      s3_sign = s3_q.sign_addend;
    end else begin
      s3_sum  = s3_sticky_q ? ~plus_one[SumW-1:0] : ~plain;
      s3_sign = s3_q.sign_product;
    end
    // the zero test compares the operands rather than waiting for the sum. A borrowed
    // difference is never zero, and a sticky addend keeps any sum off zero.
    if (!subtract) s3_zero = (product == '0) && (addend == '0);
    else s3_zero = product == addend;
    s3_zero = s3_zero && !s3_sticky_q;
    if (s3_zero) begin
      s3_sign = subtract ? (s3_q.rm == RM_RDN) : s3_q.sign_addend;
    end
  end

  // stage 4: normalize, stopping at the smallest exponent
  logic s4_valid_q;
  fpu_tag_t s4_tag_q;
  // the operand signs are spent once the sum has its own
  /* verilator lint_off UNUSEDSIGNAL */
  common_t s4_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SumW-1:0] s4_sum_q;
  logic s4_sign_q;
  logic s4_sticky_q;
  fp_exp_t s4_limit_q;

  fp_round_t s4_round;
  logic [7:0] s4_shift;

  // leading zeros by a tree of pairs over 256 bits. A block's count has its top bit set
  // only when the whole block is zero, so that bit alone steers each merge.
  function automatic logic [8:0] count_leading(logic [255:0] x);
    logic [255:0][8:0] count;
    logic [8:0] half;
    for (int i = 0; i < 256; i++) count[i] = {8'd0, !x[255-i]};
    for (int level = 1; level <= 8; level++) begin
      half = 9'd1 << (level - 1);
      for (int i = 0; i < (256 >> level); i++) begin
        if (!count[2*i][level-1]) count[i] = count[2*i];
        else if (count[2*i+1][level-1]) count[i] = half << 1;
        else count[i] = half | count[2*i+1];
      end
    end
    return count[0];
  endfunction

  // the sticky bit is read from the sum through a mask of the shift rather than from the
  // shifted sum, and the shift comes off the exponent in stage 5, so neither waits behind
  // the shifter
  always_comb begin
    logic [ SumW-1:0] stop;
    logic [SumW-65:0] below;
    // a marker bit at the smallest exponent ends the count there, so the clamp to the
    // limit needs no compare after the count
    stop = '0;
    if (s4_limit_q >= 0 && s4_limit_q < fp_exp_t'(SumW)) stop[SumW-1-int'(s4_limit_q)] = 1'b1;
    s4_shift = 8'(count_leading({s4_sum_q | stop, 1'b1, (255 - SumW)'(0)}));
    if (s4_limit_q < 0) s4_shift = 8'(s4_limit_q);
    for (int i = 0; i <= SumW - 65; i++) below[i] = 9'(i) + {1'b0, s4_shift} <= 9'(SumW - 65);
    s4_round.sign = s4_sign_q;
    s4_round.exp = s4_q.exp_top + fp_exp_t'(1);
    s4_round.mant = 64'((s4_sum_q << s4_shift) >> (SumW - 64));
    s4_round.sticky = |(s4_sum_q[SumW-65:0] & below) || s4_sticky_q;
    s4_round.fmt = s4_q.fmt;
    s4_round.rm = s4_q.rm;
    s4_round.special = s4_q.special;
    s4_round.special_value = s4_q.special_value;
    s4_round.flags = {s4_q.invalid, 4'b0};
  end

  // stage 5: round
  logic s5_valid_q;
  fpu_tag_t s5_tag_q;
  fp_round_t s5_q;
  logic [7:0] s5_shift_q;
  fp_round_t s5_round;
  xlen_t s5_result;
  logic [4:0] s5_flags;

  always_comb begin
    s5_round = s5_q;
    s5_round.exp = s5_q.exp - fp_exp_t'({6'd0, s5_shift_q});
  end

  dgf_fpu_round u_round (
      .in    (s5_round),
      .result(s5_result),
      .flags (s5_flags)
  );

  // valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
      s5_valid_q <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid;
      s3_valid_q <= s2_valid_q && !tag_killed(s2_tag_q, kill);
      s4_valid_q <= s3_valid_q && !tag_killed(s3_tag_q, kill);
      s5_valid_q <= s4_valid_q && !tag_killed(s4_tag_q, kill);
      out_valid  <= s5_valid_q && !tag_killed(s5_tag_q, kill);
    end
  end

  // data
  always_ff @(posedge clk) begin
    s2_tag_q           <= s1_tag;
    s2_q               <= s1;
    s2_product_sum_q   <= s1_product_sum;
    s2_product_carry_q <= s1_product_carry;
    s2_addend_q        <= s1_addend;
    s2_align_q         <= (in_fmt == FMT_D) ? align_double : align_single;

    s3_tag_q           <= tag_cleared(s2_tag_q, kill);
    s3_q               <= s2;
    s3_product_q       <= s2_product;
    s3_aligned_q       <= s2_aligned;
    s3_sticky_q        <= s2_sticky;

    s4_tag_q           <= tag_cleared(s3_tag_q, kill);
    s4_q               <= s3_q;
    s4_sum_q           <= s3_sum;
    s4_sign_q          <= s3_sign;
    s4_sticky_q        <= s3_sticky_q;
    s4_limit_q         <= s3_q.exp_top + fp_exp_t'(1) - emin(s3_q.fmt);

    s5_tag_q           <= tag_cleared(s4_tag_q, kill);
    s5_q               <= s4_round;
    s5_shift_q         <= s4_shift;

    out_tag            <= tag_cleared(s5_tag_q, kill);
    out_data           <= s5_result;
    out_flags          <= s5_flags;
  end

endmodule
