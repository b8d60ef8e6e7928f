package dgf_fpu_pkg;
  import dgf_pkg::*;

  // significand with its integer bit; single precision sits in the top 24 bits
  localparam int MANT_W = 53;
  // unbiased exponents, wide enough for products and quotients
  localparam int EXP_W = 14;

  typedef logic signed [EXP_W-1:0] fp_exp_t;

  // fflags bits
  localparam int FLAG_NV = 4;
  localparam int FLAG_DZ = 3;
  localparam int FLAG_OF = 2;
  localparam int FLAG_UF = 1;
  localparam int FLAG_NX = 0;

  // rounding modes
  localparam logic [2:0] RM_RNE = 3'd0;
  localparam logic [2:0] RM_RTZ = 3'd1;
  localparam logic [2:0] RM_RDN = 3'd2;
  localparam logic [2:0] RM_RUP = 3'd3;
  localparam logic [2:0] RM_RMM = 3'd4;
  localparam logic [2:0] RM_DYN = 3'd7;

  localparam xlen_t QNAN_S = 64'hffff_ffff_7fc0_0000;
  localparam xlen_t QNAN_D = 64'h7ff8_0000_0000_0000;

  typedef struct packed {
    logic              sign;
    fp_exp_t           exp;
    logic [MANT_W-1:0] mant;
    logic              zero;
    logic infinite;
    logic              nan;
    logic              snan;
  } fp_value_t;

  // what every stage carries of its micro-op
  typedef struct packed {
    rob_id_t rob;
    preg_t   pdst;
    brmask_t brmask;
  } fpu_tag_t;

  // a result ready for rounding, or a finished special value
  typedef struct packed {
    logic        sign;
    fp_exp_t     exp;
    logic [63:0] mant;
    logic        sticky;
    fp_fmt_e     fmt;
    logic [2:0]  rm;
    logic        special;
    xlen_t       special_value;
    logic [4:0]  flags;
  } fp_round_t;

  function automatic fp_exp_t emin(fp_fmt_e fmt);
    return (fmt == FMT_D) ? fp_exp_t'(-1022) : fp_exp_t'(-126);
  endfunction

  function automatic xlen_t canonical_nan(fp_fmt_e fmt);
    return (fmt == FMT_D) ? QNAN_D : QNAN_S;
  endfunction

  function automatic xlen_t infinity(fp_fmt_e fmt, logic sign);
    return (fmt == FMT_D) ? {sign, 11'h7ff, 52'd0} : {32'hffff_ffff, sign, 8'hff, 23'd0};
  endfunction

  function automatic xlen_t signed_zero(fp_fmt_e fmt, logic sign);
    return (fmt == FMT_D) ? {sign, 63'd0} : {32'hffff_ffff, sign, 31'd0};
  endfunction

  // an improperly boxed single is the canonical nan
  function automatic logic [31:0] unbox(xlen_t raw);
    return (&raw[63:32]) ? raw[31:0] : 32'h7fc0_0000;
  endfunction

  // a single with its upper half forced to ones
  function automatic xlen_t boxed(xlen_t raw, fp_fmt_e fmt);
    return (fmt == FMT_D) ? raw : {32'hffff_ffff, raw[31:0]};
  endfunction

  function automatic fp_value_t unpack(xlen_t raw, fp_fmt_e fmt);
    fp_value_t v;
    logic [10:0] biased;
    logic [51:0] frac;
    logic exp_max;
    if (fmt == FMT_D) begin
      v.sign  = raw[63];
      biased  = raw[62:52];
      frac    = raw[51:0];
      exp_max = &raw[62:52];
      v.exp   = fp_exp_t'({3'b0, (biased == '0) ? 11'd1 : biased}) - fp_exp_t'(1023);
    end else begin
      logic [31:0] single;
      single  = unbox(raw);
      v.sign  = single[31];
      biased  = {3'b0, single[30:23]};
      frac    = {single[22:0], 29'd0};
      exp_max = &single[30:23];
      v.exp   = fp_exp_t'({3'b0, (biased == '0) ? 11'd1 : biased}) - fp_exp_t'(127);
    end
    v.mant = {biased != '0, frac};
    v.zero = (biased == '0) && (frac == '0);
    v.infinite = exp_max && (frac == '0);
    v.nan = exp_max && (frac != '0);
    v.snan = v.nan && !frac[51];
    return v;
  endfunction

  // the exponent plays no part in the class
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [9:0] classify(fp_value_t v);
    logic [9:0] c;
    logic subnormal;
    subnormal = !v.mant[MANT_W-1] && !v.zero;
    c = '0;
    c[0] = v.sign && v.infinite;
    c[1] = v.sign && !v.infinite && !v.nan && !v.zero && !subnormal;
    c[2] = v.sign && subnormal;
    c[3] = v.sign && v.zero;
    c[4] = !v.sign && v.zero;
    c[5] = !v.sign && subnormal;
    c[6] = !v.sign && !v.infinite && !v.nan && !v.zero && !subnormal;
    c[7] = !v.sign && v.infinite;
    c[8] = v.snan;
    c[9] = v.nan && !v.snan;
    if (v.nan) c[7:0] = '0;
    return c;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic round_up(logic [2:0] rm, logic sign, logic lsb, logic guard, logic rest);
    case (rm)
      RM_RNE:  return guard && (rest || lsb);
      RM_RDN:  return sign && (guard || rest);
      RM_RUP:  return !sign && (guard || rest);
      RM_RMM:  return guard;
      RM_RTZ:  return 1'b0;
      default: return 1'b0;
    endcase
  endfunction

  // leading zeros by a tree of pairs. A block's count has its top bit set only when the
  // whole block is zero, so that bit alone steers each merge.
  function automatic logic [6:0] lzc64(logic [63:0] x);
    logic [63:0][6:0] count;
    logic [6:0] half;
    for (int i = 0; i < 64; i++) count[i] = {6'd0, !x[63-i]};
    for (int level = 1; level <= 6; level++) begin
      half = 7'd1 << (level - 1);
      for (int i = 0; i < (64 >> level); i++) begin
        if (!count[2*i][level-1]) count[i] = count[2*i];
        else if (count[2*i+1][level-1]) count[i] = half << 1;
        else count[i] = half | count[2*i+1];
      end
    end
    return count[0];
  endfunction

  // or of each bit with every bit below it, by a brent-kung tree
  function automatic logic [63:0] prefix_or(logic [63:0] x);
    logic [63:0] y;
    y = x;
    for (int level = 0; level < 6; level++) begin
      for (int i = (2 << level) - 1; i < 64; i += 2 << level) y[i] = y[i] | y[i-(1<<level)];
    end
    for (int level = 4; level >= 0; level--) begin
      for (int i = (3 << level) - 1; i < 64; i += 2 << level) y[i] = y[i] | y[i-(1<<level)];
    end
    return y;
  endfunction

  // x plus a carry in, with the carry out on top; the carries come from the prefix tree
  // because a plain increment is built as a chain
  function automatic logic [64:0] increment64(logic [63:0] x, logic carry_in);
    logic [63:0] ones;
    ones = ~prefix_or(~x);
    return {carry_in & ones[63], x ^ ({ones[62:0], 1'b1} & {64{carry_in}})};
  endfunction

  function automatic fp_round_t special_result(xlen_t value, logic [4:0] flags);
    fp_round_t r;
    r = '0;
    r.special = 1'b1;
    r.special_value = value;
    r.flags = flags;
    return r;
  endfunction

  // branch resolution and flush as seen by every stage
  typedef struct packed {
    logic   flush;
    logic   branch;
    logic   mispredict;
    brtag_t tag;
  } fpu_kill_t;

  // the kill looks at the branch mask alone
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic tag_killed(fpu_tag_t tag, fpu_kill_t kill);
    return kill.flush || killed_by(tag.brmask, kill.branch && kill.mispredict, kill.tag);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // a resolved branch frees its tag whatever the outcome
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fpu_tag_t tag_cleared(fpu_tag_t tag, fpu_kill_t kill);
    fpu_tag_t t;
    t = tag;
    t.brmask = clear_tag(tag.brmask, kill.branch, kill.tag);
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
