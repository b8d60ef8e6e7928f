module dgf_fpu_fp1
  import dgf_pkg::*;
  import dgf_fpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           ex_valid,
    input fpu_tag_t       ex_tag,
    input fu_e            ex_fu,
    input fp_op_e         ex_op,
    input fp_fmt_e        ex_fmt,
    input logic     [2:0] ex_rm,
    input logic     [2:0] ex_imm,
    input xlen_t          ex_a,
    input xlen_t          ex_b,

    input logic           i2f_valid,
    input fpu_tag_t       i2f_tag,
    input fp_op_e         i2f_op,
    input fp_fmt_e        i2f_fmt,
    input logic     [2:0] i2f_rm,
    input cvt_int_e       i2f_type,
    input xlen_t          i2f_x,

    input logic   flush_valid,
    input logic   branch_valid,
    input logic   branch_mispredict,
    input brtag_t branch_tag,

    output logic  div_busy,
    output logic  div_request,
    output preg_t div_request_pdst,
    input  logic  div_grant,

    output logic           fp_valid,
    output fpu_tag_t       fp_tag,
    output xlen_t          fp_data,
    output logic     [4:0] fp_flags,

    output logic           int_valid,
    output fpu_tag_t       int_tag,
    output xlen_t          int_data,
    output logic     [4:0] int_flags
);

  fpu_kill_t kill;

  assign kill = '{
          flush: flush_valid,
          branch: branch_valid,
          mispredict: branch_mispredict,
          tag: branch_tag
      };

  logic ex_live;
  fp_value_t a;
  fp_value_t b;
  fpu_tag_t ex_tag_next;

  assign ex_live = ex_valid && !tag_killed(ex_tag, kill);
  assign ex_tag_next = tag_cleared(ex_tag, kill);
  fp_fmt_e source_fmt;

  // a conversion between formats reads its source format from the immediate
  always_comb begin
    source_fmt = ex_fmt;
    if (ex_fu == FU_FCVT && ex_op == FP_CVT_F_F) source_fmt = ex_imm[2] ? FMT_D : FMT_S;
  end

  assign a = unpack(ex_a, source_fmt);
  assign b = unpack(ex_b, ex_fmt);

  // the compares and the add read a single as if it were boxed, to keep the box test off
  // their paths. A badly boxed operand is a nan, and the nan tests use the true unpack.
  fp_value_t a_data;
  fp_value_t b_data;

  assign a_data = unpack(boxed(ex_a, source_fmt), source_fmt);
  assign b_data = unpack(boxed(ex_b, ex_fmt), ex_fmt);

  // misc: sign injection, min and max, compares, classify, moves

  // a pairwise tree of greater and equal flags, because a plain compare maps to a chain
  function automatic logic magnitude_less(logic [62:0] x, logic [62:0] y);
    logic [63:0] wide_x;
    logic [63:0] wide_y;
    logic [63:0] less_flag;
    logic [63:0] equal_flag;
    wide_x = {1'b0, x};
    wide_y = {1'b0, y};
    less_flag = ~wide_x & wide_y;
    equal_flag = ~(wide_x ^ wide_y);
    for (int level = 0; level < 6; level++) begin
      for (int i = 0; i < 64 >> (level + 1); i++) begin
        less_flag[i]  = less_flag[2*i+1] || (equal_flag[2*i+1] && less_flag[2*i]);
        equal_flag[i] = equal_flag[2*i+1] && equal_flag[2*i];
      end
    end
    return less_flag[0];
  endfunction

  typedef struct packed {
    logic       int_dest;
    xlen_t      data;
    logic [4:0] flags;
  } misc_t;

  misc_t misc;

  always_comb begin
    logic [62:0] magnitude_a;
    logic [31:0] single_a;
    logic [31:0] single_b;
    logic [62:0] magnitude_b;
    logic both_zero;
    logic less;
    logic equal;
    logic any_snan;
    logic sign;
    xlen_t boxed_a;
    xlen_t boxed_b;
    sign = a.sign;
    if (ex_fmt == FMT_D) begin
      magnitude_a = ex_a[62:0];
      magnitude_b = ex_b[62:0];
      boxed_a = ex_a;
      boxed_b = ex_b;
      single_a = '0;
      single_b = '0;
    end else begin
      single_a = unbox(ex_a);
      single_b = unbox(ex_b);
      magnitude_a = {32'd0, ex_a[30:0]};
      magnitude_b = {32'd0, ex_b[30:0]};
      boxed_a = {32'hffff_ffff, single_a};
      boxed_b = {32'hffff_ffff, single_b};
    end
    both_zero = a_data.zero && b_data.zero;
    if (a_data.sign != b_data.sign) less = a_data.sign;
    else if (a_data.sign) less = magnitude_less(magnitude_b, magnitude_a);
    else less = magnitude_less(magnitude_a, magnitude_b);
    equal = both_zero || (a_data.sign == b_data.sign && magnitude_a == magnitude_b);
    any_snan = a.snan || b.snan;

    misc = '0;
    case (ex_op)
      FP_SGNJ, FP_SGNJN, FP_SGNJX: begin
        if (ex_op == FP_SGNJ) sign = b.sign;
        else if (ex_op == FP_SGNJN) sign = !b.sign;
        else sign = a.sign ^ b.sign;
        misc.data = boxed_a;
        if (ex_fmt == FMT_D) misc.data[63] = sign;
        else misc.data[31] = sign;
      end
      FP_MIN, FP_MAX: begin
        misc.flags[FLAG_NV] = any_snan;
        if (a.nan && b.nan) misc.data = canonical_nan(ex_fmt);
        else if (a.nan) misc.data = boxed_b;
        else if (b.nan) misc.data = boxed_a;
        else if ((ex_op == FP_MIN) == less) misc.data = boxed_a;
        else misc.data = boxed_b;
      end
      FP_EQ: begin
        misc.int_dest = 1'b1;
        misc.flags[FLAG_NV] = any_snan;
        misc.data = xlen_t'(!a.nan && !b.nan && equal);
      end
      FP_LT, FP_LE: begin
        misc.int_dest = 1'b1;
        misc.flags[FLAG_NV] = a.nan || b.nan;
        misc.data = xlen_t'(!a.nan && !b.nan && ((less && !both_zero) || (ex_op == FP_LE && equal)));
      end
      FP_CLASS: begin
        misc.int_dest = 1'b1;
        misc.data = xlen_t'(classify(a));
      end
      default: begin
        misc.int_dest = 1'b1;
        misc.data = (ex_fmt == FMT_D) ? ex_a : {{32{ex_a[31]}}, ex_a[31:0]};
      end
    endcase
  end

  // add, stage 1: order by exponent and align the smaller operand

  // a subnormal's field counts as one
  function automatic fp_exp_t exponent_field(logic [10:0] x);
    return fp_exp_t'({3'd0, (x == '0) ? 11'd1 : x});
  endfunction

  typedef struct packed {
    logic        subtract;
    logic        sign_greater;
    logic        sign_lesser;
    fp_exp_t     exp_greater;
    logic [55:0] greater;
    logic [55:0] lesser;
    fp_fmt_e     fmt;
    logic [2:0]  rm;
    logic        special;
    xlen_t       special_value;
    logic        invalid;
  } add_t;

  // A distance of 56 or more shifts everything out, so the low six bits drive the shifter and
  // the rest only clear its output. A negative distance clears it too. The bits shifted out
  // are nonzero when the significand has fewer trailing zeros than the distance, a count
  // taken from the operand alone, so the distance drives only the shifter.
  function automatic logic [55:0] align(logic [MANT_W-1:0] mant, logic [6:0] trailing,
                                        fp_exp_t distance, logic [5:0] upper_amount);
    logic far;
    logic [5:0] amount;
    logic [27:0] lower;
    logic [27:0] upper;
    logic [55:0] shifted;
    logic lost;
    far = |distance[EXP_W-1:6];
    amount = distance[5:0];
    lower = 28'({mant, 3'b0} >> amount);
    upper = 28'({mant, 3'b0} >> upper_amount >> 28);
    shifted = far ? '0 : {upper, lower};
    lost = far ? |mant : trailing < {1'b0, amount};
    return {shifted[55:1], shifted[0] || lost};
  endfunction

  // trailing zeros of a significand with its three low guard bits, 64 for zero
  function automatic logic [6:0] trailing_zeros(logic [MANT_W-1:0] mant);
    logic [55:0] reversed;
    reversed = {<<{{mant, 3'b0}}};
    return lzc64({reversed, 8'd0});
  endfunction

  add_t add;
  fp_exp_t field_double_a;
  fp_exp_t field_double_b;
  fp_exp_t field_single_a;
  fp_exp_t field_single_b;
  fp_exp_t [1:0] difference_double;
  fp_exp_t [1:0] difference_single;

  assign field_double_a = exponent_field(ex_a[62:52]);
  assign field_double_b = exponent_field(ex_b[62:52]);
  assign field_single_a = exponent_field({3'd0, ex_a[30:23]});
  assign field_single_b = exponent_field({3'd0, ex_b[30:23]});
  assign difference_double[0] = field_double_a - field_double_b;
  assign difference_double[1] = field_double_b - field_double_a;
  assign difference_single[0] = field_single_a - field_single_b;
  assign difference_single[1] = field_single_b - field_single_a;

  // The upper half of each aligner takes its shift from a copy of the distance's low bits,
  // kept apart so that each copy drives half of the shifter.
  (* keep *) logic [1:0][5:0] upper_amount;
  assign upper_amount[0] = (ex_fmt == FMT_D) ? difference_double[0][5:0] :
      difference_single[0][5:0];
  assign upper_amount[1] = (ex_fmt == FMT_D) ? difference_double[1][5:0] :
      difference_single[1][5:0];

  always_comb begin
    // the class flags were used above; only sign, exponent and significand move on
    /* verilator lint_off UNUSEDSIGNAL */
    fp_value_t x;
    fp_value_t y;
    // the true unpack of the second operand gives only its sign and class flags here
    fp_value_t bn;
    /* verilator lint_on UNUSEDSIGNAL */
    fp_exp_t a_minus_b;
    fp_exp_t b_minus_a;
    logic [55:0] aligned_a;
    logic [55:0] aligned_b;
    fp_value_t bn_data;
    bn = b;
    bn.sign = b.sign ^ (ex_op == FP_SUB);
    bn_data = b_data;
    bn_data.sign = bn.sign;

    // both differences are formed from the biased fields of both formats at once, and the
    // sign of one orders the operands, so neither a compare, the bias nor the format decode
    // sits ahead of the subtract
    if (ex_fmt == FMT_D) begin
      a_minus_b = difference_double[0];
      b_minus_a = difference_double[1];
    end else begin
      a_minus_b = difference_single[0];
      b_minus_a = difference_single[1];
    end

    // Each operand is aligned by its own distance and the order picks one after the
    // shifters, to keep the order select off the shift path. A subtraction takes the lesser
    // operand inverted here, ahead of the adder.
    add.subtract = a_data.sign != bn_data.sign;
    aligned_a = align(a_data.mant, trailing_zeros(a_data.mant), b_minus_a, upper_amount[1]) ^
        {56{add.subtract}};
    aligned_b = align(bn_data.mant, trailing_zeros(bn_data.mant), a_minus_b, upper_amount[0]) ^
        {56{add.subtract}};
    if (!a_minus_b[EXP_W-1]) begin
      x = a_data;
      y = bn_data;
      add.lesser = aligned_b;
    end else begin
      x = bn_data;
      y = a_data;
      add.lesser = aligned_a;
    end
    add.sign_greater = x.sign;
    add.sign_lesser = y.sign;
    add.exp_greater = x.exp;
    add.greater = {x.mant, 3'b0};
    add.fmt = ex_fmt;
    add.rm = ex_rm;
    add.invalid = a.snan || bn.snan || (a.infinite && bn.infinite && a.sign != bn.sign);
    add.special = a.nan || bn.nan || a.infinite || bn.infinite;
    if (a.nan || bn.nan || add.invalid) add.special_value = canonical_nan(ex_fmt);
    else if (a.infinite) add.special_value = infinity(ex_fmt, a.sign);
    else add.special_value = infinity(ex_fmt, bn.sign);
  end

  // conversions from fp, stage 1

  typedef struct packed {
    logic       to_int;
    fp_fmt_e    fmt;
    logic [2:0] rm;
    cvt_int_e   kind;
    fp_value_t  value;
    logic [6:0] right;
    logic       overflow;
  } cvt_t;

  cvt_t cvt;

  always_comb begin
    fp_exp_t right;
    cvt.to_int = ex_op == FP_CVT_I_F;
    cvt.fmt = ex_fmt;
    cvt.rm = ex_rm;
    cvt.kind = cvt_int_e'(ex_imm[1:0]);
    cvt.value = a;
    right = fp_exp_t'(63) - a.exp;
    cvt.overflow = right < 0;
    cvt.right = (right < 0) ? 7'd0 : ((right > fp_exp_t'(65)) ? 7'd65 : 7'(right));
  end

  // integer to fp, stage 1

  typedef struct packed {
    logic       move;
    xlen_t      moved;
    logic       sign;
    xlen_t      magnitude;
    fp_fmt_e    fmt;
    logic [2:0] rm;
  } i2f_t;

  i2f_t i2f;

  always_comb begin
    xlen_t value;
    logic  signed_kind;
    case (i2f_type)
      CVT_W:   value = {{32{i2f_x[31]}}, i2f_x[31:0]};
      CVT_WU:  value = {32'd0, i2f_x[31:0]};
      default: value = i2f_x;
    endcase
    signed_kind = i2f_type == CVT_W || i2f_type == CVT_L;
    i2f.move = i2f_op == FP_MV_F_X;
    i2f.moved = (i2f_fmt == FMT_D) ? i2f_x : {32'hffff_ffff, i2f_x[31:0]};
    i2f.sign = signed_kind && value[63];
    // negate by flipping every bit above the lowest one, from the prefix tree
    i2f.magnitude = value ^ ((prefix_or(value) << 1) & {XLEN{i2f.sign}});
    i2f.fmt = i2f_fmt;
    i2f.rm = i2f_rm;
  end

  // stage 1 registers
  logic misc_valid_q;
  logic add_valid_q;
  logic cvt_valid_q;
  logic i2f_valid_q;
  fpu_tag_t misc_tag_q;
  fpu_tag_t add_tag_q;
  fpu_tag_t cvt_tag_q;
  fpu_tag_t i2f_tag_q;
  misc_t misc_q;
  add_t add_q;
  cvt_t cvt_q;
  i2f_t i2f_q;

  // add, stage 2: add, normalize
  fp_round_t add_round;
  logic add_subtract;
  logic [56:0] add_plain;
  logic [56:0] add_plus_one;

  // a subtraction adds the inverted lesser operand, and a borrowed result is the inverse of
  // the plain sum, so one adder serves both orders
  assign add_subtract = add_q.subtract;

  dgf_fpu_adder #(
      .WIDTH(56)
  ) u_add (
      .a           (add_q.greater),
      .b           (add_q.lesser),
      .sum         (add_plain),
      .sum_plus_one(add_plus_one)
  );

  always_comb begin
    logic [56:0] sum;
    logic sign;
    logic zero;
    fp_exp_t limit;
    logic [56:0] stop;
    logic [6:0] shift;
    logic [56:0] shifted;
    logic [56:0] sum_carried;
    logic [56:0] sum_borrowed;
    logic [6:0] shift_plain;
    logic [6:0] shift_carried;
    logic [6:0] shift_borrowed;
    sum_carried = {1'b0, add_plus_one[55:0]};
    sum_borrowed = {1'b0, ~add_plain[55:0]};
    sign = add_q.sign_greater;
    if (!add_subtract) begin
      sum = add_plain;
    end else if (add_plus_one[56]) begin
      sum = sum_carried;
    end else begin
      sum  = sum_borrowed;
      sign = add_q.sign_lesser;
    end
    // the zero test compares the operands rather than waiting for the sum
    if (add_subtract) zero = add_q.greater == ~add_q.lesser;
    else zero = (add_q.greater == '0) && (add_q.lesser == '0);
    if (zero) sign = add_subtract ? (add_q.rm == RM_RDN) : add_q.sign_greater;
    // a marker bit at the smallest exponent ends the count there, so the clamp needs no
    // compare after the count
    limit = add_q.exp_greater + fp_exp_t'(1) - emin(add_q.fmt);
    stop  = '0;
    if (limit >= 0 && limit < fp_exp_t'(57)) stop[56-int'(limit)] = 1'b1;
    // each possible sum is counted on its own, so the count does not wait for the choice
    shift_plain = lzc64({add_plain | stop, 7'd0});
    shift_carried = lzc64({sum_carried | stop, 7'd0});
    shift_borrowed = lzc64({sum_borrowed | stop, 7'd0});
    if (!add_subtract) shift = shift_plain;
    else if (add_plus_one[56]) shift = shift_carried;
    else shift = shift_borrowed;
    shifted = sum << shift;
    add_round = '0;
    add_round.sign = sign;
    add_round.exp = add_q.exp_greater + fp_exp_t'(1) - fp_exp_t'({7'd0, shift});
    add_round.mant = {shifted, 7'd0};
    add_round.fmt = add_q.fmt;
    add_round.rm = add_q.rm;
    add_round.special = add_q.special;
    add_round.special_value = add_q.special_value;
    add_round.flags = {add_q.invalid, 4'b0};
  end

  // fp to fp, stage 2: fit into the destination format
  fp_round_t f2f_round;

  always_comb begin
    fp_value_t v;
    logic [63:0] mant;
    logic [6:0] leading;
    fp_exp_t low;
    fp_exp_t room;
    logic [6:0] shift;
    logic [127:0] wide;
    v = cvt_q.value;
    mant = {v.mant, 11'd0};
    leading = lzc64(mant);
    low = emin(cvt_q.fmt);
    room = v.exp - low;
    f2f_round = '0;
    shift = '0;
    wide = '0;
    f2f_round.sign = v.sign;
    f2f_round.fmt = cvt_q.fmt;
    f2f_round.rm = cvt_q.rm;
    if (room >= 0) begin
      shift = (fp_exp_t'({7'd0, leading}) > room) ? 7'(room) : leading;
      f2f_round.mant = mant << shift;
      f2f_round.exp = v.exp - fp_exp_t'({7'd0, shift});
    end else begin
      wide = {mant, 64'd0} >> ((room < fp_exp_t'(-65)) ? 7'd65 : 7'(-room));
      f2f_round.mant = wide[127:64];
      f2f_round.sticky = wide[63:0] != '0;
      f2f_round.exp = low;
    end
    if (v.nan) begin
      f2f_round = special_result(canonical_nan(cvt_q.fmt), {v.snan, 4'b0});
    end else if (v.infinite) begin
      f2f_round = special_result(infinity(cvt_q.fmt, v.sign), '0);
    end else if (v.zero) begin
      f2f_round = special_result(signed_zero(cvt_q.fmt, v.sign), '0);
    end
  end

  // fp to integer, stage 2: shift to the binary point and decide the rounding

  typedef struct packed {
    xlen_t    integer_part;
    logic     up;
    logic     inexact;
    logic     sign;
    logic     overflow;
    logic     nan;
    cvt_int_e kind;
  } f2i_t;

  f2i_t f2i;

  always_comb begin
    logic [127:0] wide;
    wide = {cvt_q.value.mant, 11'd0, 64'd0} >> cvt_q.right;
    f2i.integer_part = wide[127:64];
    f2i.inexact = wide[63:0] != '0;
    f2i.up = round_up(cvt_q.rm, cvt_q.value.sign, wide[64], wide[63], wide[62:0] != '0);
    f2i.sign = cvt_q.value.sign && !cvt_q.value.nan;
    f2i.overflow = cvt_q.overflow;
    f2i.nan = cvt_q.value.nan;
    f2i.kind = cvt_q.kind;
  end

  // integer to fp, stage 2: normalize
  fp_round_t i2f_round;

  always_comb begin
    logic [6:0] leading;
    leading = lzc64(i2f_q.magnitude);
    i2f_round = '0;
    i2f_round.sign = i2f_q.sign;
    i2f_round.exp = fp_exp_t'(63) - fp_exp_t'({7'd0, leading});
    i2f_round.mant = i2f_q.magnitude << leading;
    i2f_round.fmt = i2f_q.fmt;
    i2f_round.rm = i2f_q.rm;
    if (i2f_q.move) i2f_round = special_result(i2f_q.moved, '0);
    else if (i2f_q.magnitude == '0) i2f_round = special_result(signed_zero(i2f_q.fmt, 1'b0), '0);
  end

  // divide and square root
  logic div_present;
  fpu_tag_t div_present_tag;
  fp_round_t div_present_value;

  dgf_fpu_div u_div (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (ex_live && ex_fu == FU_FDIV),
      .start_tag        (ex_tag_next),
      .start_sqrt       (ex_op == FP_SQRT),
      .start_fmt        (ex_fmt),
      .start_rm         (ex_rm),
      .start_a          (a),
      .start_b          (b),
      .flush_valid      (flush_valid),
      .branch_valid     (branch_valid),
      .branch_mispredict(branch_mispredict),
      .branch_tag       (branch_tag),
      .busy             (div_busy),
      .request          (div_request),
      .request_pdst     (div_request_pdst),
      .grant            (div_grant),
      .present          (div_present),
      .present_tag      (div_present_tag),
      .present_value    (div_present_value)
  );

  // stage 2 registers: the shared rounding stage and fp to integer
  logic rnd_valid_q;
  fpu_tag_t rnd_tag_q;
  fp_round_t rnd_q;
  logic f2i_valid_q;
  fpu_tag_t f2i_tag_q;
  f2i_t f2i_q;

  logic rnd_valid_d;
  fpu_tag_t rnd_tag_d;
  fp_round_t rnd_d;

  // the issue reservations keep these sources apart; the order only
  // settles the mux
  always_comb begin
    rnd_valid_d = 1'b1;
    if (add_valid_q && !tag_killed(add_tag_q, kill)) begin
      rnd_tag_d = tag_cleared(add_tag_q, kill);
      rnd_d = add_round;
    end else if (cvt_valid_q && !cvt_q.to_int && !tag_killed(cvt_tag_q, kill)) begin
      rnd_tag_d = tag_cleared(cvt_tag_q, kill);
      rnd_d = f2f_round;
    end else if (i2f_valid_q && !tag_killed(i2f_tag_q, kill)) begin
      rnd_tag_d = tag_cleared(i2f_tag_q, kill);
      rnd_d = i2f_round;
    end else begin
      rnd_valid_d = div_present;
      rnd_tag_d = div_present_tag;
      rnd_d = div_present_value;
    end
  end

  // stage 3: round, and finish integer results
  xlen_t rnd_result;
  logic [4:0] rnd_flags;

  dgf_fpu_round u_round (
      .in    (rnd_q),
      .result(rnd_result),
      .flags (rnd_flags)
  );

  xlen_t f2i_result;
  logic [4:0] f2i_flags;

  always_comb begin
    logic [64:0] magnitude;
    logic [63:0] negated;
    logic fits;
    xlen_t value;
    xlen_t limit;
    magnitude = increment64(f2i_q.integer_part, f2i_q.up);
    negated = 64'(increment64(~f2i_q.integer_part, !f2i_q.up));
    value = f2i_q.sign ? negated : magnitude[63:0];
    case (f2i_q.kind)
      CVT_W: begin
        fits = f2i_q.sign ? (magnitude[64:31] == '0 || magnitude == 65'h0_8000_0000) :
            (magnitude[64:31] == '0);
        limit = f2i_q.sign ? 64'hffff_ffff_8000_0000 : 64'h0000_0000_7fff_ffff;
        value = {{32{value[31]}}, value[31:0]};
      end
      CVT_WU: begin
        fits  = f2i_q.sign ? (magnitude == '0) : (magnitude[64:32] == '0);
        limit = f2i_q.sign ? 64'h0 : 64'hffff_ffff_ffff_ffff;
        value = {{32{value[31]}}, value[31:0]};
      end
      CVT_L: begin
        fits = f2i_q.sign ? (magnitude[64:63] == '0 || magnitude == {2'b01, 63'd0}) :
            (magnitude[64:63] == '0);
        limit = f2i_q.sign ? 64'h8000_0000_0000_0000 : 64'h7fff_ffff_ffff_ffff;
      end
      default: begin
        fits  = f2i_q.sign ? (magnitude == '0) : !magnitude[64];
        limit = f2i_q.sign ? 64'h0 : 64'hffff_ffff_ffff_ffff;
      end
    endcase
    f2i_flags = '0;
    if (f2i_q.nan || f2i_q.overflow || !fits) begin
      f2i_result = limit;
      f2i_flags[FLAG_NV] = 1'b1;
    end else begin
      f2i_result = value;
      f2i_flags[FLAG_NX] = f2i_q.inexact;
    end
  end

  // registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      misc_valid_q <= 1'b0;
      add_valid_q  <= 1'b0;
      cvt_valid_q  <= 1'b0;
      i2f_valid_q  <= 1'b0;
      rnd_valid_q  <= 1'b0;
      f2i_valid_q  <= 1'b0;
      fp_valid     <= 1'b0;
      int_valid    <= 1'b0;
    end else begin
      misc_valid_q <= ex_live && ex_fu == FU_FMISC;
      add_valid_q <= ex_live && ex_fu == FU_FADD;
      cvt_valid_q <= ex_live && ex_fu == FU_FCVT;
      i2f_valid_q <= i2f_valid && !tag_killed(i2f_tag, kill);
      rnd_valid_q <= rnd_valid_d;
      f2i_valid_q <= cvt_valid_q && cvt_q.to_int && !tag_killed(cvt_tag_q, kill);
      fp_valid <= (rnd_valid_q && !tag_killed(
          rnd_tag_q, kill
      )) || (misc_valid_q && !misc_q.int_dest && !tag_killed(
          misc_tag_q, kill
      ));
      int_valid <= (f2i_valid_q && !tag_killed(
          f2i_tag_q, kill
      )) || (misc_valid_q && misc_q.int_dest && !tag_killed(
          misc_tag_q, kill
      ));
    end
  end

  always_ff @(posedge clk) begin
    misc_tag_q <= ex_tag_next;
    add_tag_q  <= ex_tag_next;
    cvt_tag_q  <= ex_tag_next;
    i2f_tag_q  <= tag_cleared(i2f_tag, kill);
    misc_q     <= misc;
    add_q      <= add;
    cvt_q      <= cvt;
    i2f_q      <= i2f;

    rnd_tag_q  <= rnd_tag_d;
    rnd_q      <= rnd_d;
    f2i_tag_q  <= tag_cleared(cvt_tag_q, kill);
    f2i_q      <= f2i;

    if (rnd_valid_q) begin
      fp_tag   <= tag_cleared(rnd_tag_q, kill);
      fp_data  <= rnd_result;
      fp_flags <= rnd_flags;
    end else begin
      fp_tag   <= tag_cleared(misc_tag_q, kill);
      fp_data  <= misc_q.data;
      fp_flags <= misc_q.flags;
    end
    if (f2i_valid_q) begin
      int_tag   <= tag_cleared(f2i_tag_q, kill);
      int_data  <= f2i_result;
      int_flags <= f2i_flags;
    end else begin
      int_tag   <= tag_cleared(misc_tag_q, kill);
      int_data  <= misc_q.data;
      int_flags <= misc_q.flags;
    end
  end

endmodule
