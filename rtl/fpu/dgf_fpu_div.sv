module dgf_fpu_div
  import dgf_pkg::*;
  import dgf_fpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            start,
    input fpu_tag_t        start_tag,
    input logic            start_sqrt,
    input fp_fmt_e         start_fmt,
    input logic      [2:0] start_rm,
    input fp_value_t       start_a,
    input fp_value_t       start_b,

    input logic   flush_valid,
    input logic   branch_valid,
    input logic   branch_mispredict,
    input brtag_t branch_tag,

    output logic  busy,
    output logic  request,
    output preg_t request_pdst,
    input  logic  grant,

    // the result enters the shared rounding stage four cycles after the grant
    output logic      present,
    output fpu_tag_t  present_tag,
    output fp_round_t present_value
);

  // residual: four integer and 56 fraction bits; root and quotient: one
  // integer and 56 fraction bits
  localparam int ResW = 60;
  localparam int Frac = 56;
  localparam int RootW = Frac + 1;
  localparam int StepsPerCycle = 4;
  localparam int CyclesD = 14;
  localparam int CyclesS = 7;
  localparam int SlotDelay = 4;

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_PREP,
    DIV_ITER,
    DIV_REM,
    DIV_FIX,
    DIV_NORM,
    DIV_DONE
  } div_state_e;

  div_state_e state_q;
  fpu_tag_t tag_q;
  logic granted_q;
  logic [1:0] slot_count_q;
  logic [3:0] count_q;

  logic sqrt_q;
  fp_fmt_e fmt_q;
  logic [2:0] rm_q;
  fp_value_t a_q;
  // the sign of the divisor is folded into sign_q at the start
  /* verilator lint_off UNUSEDSIGNAL */
  fp_value_t b_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sign_q;
  fp_exp_t exp_q;

  logic [ResW-1:0] sum_q;
  logic [ResW-1:0] carry_q;
  logic [ResW-1:0] divisor_q;
  logic [RootW-1:0] root_q;
  logic [RootW-1:0] root_minus_q;
  logic [RootW-1:0] mask_q;
  logic [ResW-1:0] residual_q;
  logic sticky_q;
  fp_round_t result_q;

  fpu_kill_t kill;
  logic killed;
  assign kill = '{
          flush: flush_valid,
          branch: branch_valid,
          mispredict: branch_mispredict,
          tag: branch_tag
      };
  assign killed = tag_killed(tag_q, kill);

  assign busy = state_q != DIV_IDLE;
  assign request = !granted_q && !killed &&
      ((state_q == DIV_ITER && count_q <= 4'd1) || state_q == DIV_REM || state_q == DIV_FIX ||
       state_q == DIV_NORM || state_q == DIV_DONE);
  assign request_pdst = tag_q.pdst;
  assign present = state_q == DIV_DONE && granted_q && slot_count_q == '0 && !killed;
  assign present_tag = tag_cleared(tag_q, kill);
  assign present_value = result_q;

  // prep: normalize the operands, catch the special cases
  fp_round_t prep_special;
  logic prep_is_special;
  logic [MANT_W-1:0] prep_a_mant;
  logic [MANT_W-1:0] prep_b_mant;
  fp_exp_t prep_exp;
  logic prep_odd;

  always_comb begin
    logic [6:0] lead_a;
    logic [6:0] lead_b;
    fp_exp_t exp_a;
    fp_exp_t exp_b;
    logic [4:0] flags;
    lead_a = lzc64({a_q.mant, 11'd0});
    lead_b = lzc64({b_q.mant, 11'd0});
    prep_a_mant = a_q.mant << lead_a;
    prep_b_mant = b_q.mant << lead_b;
    exp_a = a_q.exp - fp_exp_t'({7'd0, lead_a});
    exp_b = b_q.exp - fp_exp_t'({7'd0, lead_b});
    prep_odd = exp_a[0];
    if (sqrt_q) prep_exp = exp_a >>> 1;
    else prep_exp = exp_a - exp_b;

    flags = '0;
    prep_is_special = 1'b1;
    prep_special = '0;
    if (sqrt_q) begin
      flags[FLAG_NV] = a_q.snan || (a_q.sign && !a_q.zero && !a_q.nan);
      if (a_q.nan || flags[FLAG_NV]) prep_special = special_result(canonical_nan(fmt_q), flags);
      else if (a_q.zero) prep_special = special_result(signed_zero(fmt_q, a_q.sign), flags);
      else if (a_q.infinite) prep_special = special_result(infinity(fmt_q, 1'b0), flags);
      else prep_is_special = 1'b0;
    end else begin
      flags[FLAG_NV] = a_q.snan || b_q.snan || (a_q.infinite && b_q.infinite) || (a_q.zero && b_q.zero);
      flags[FLAG_DZ] = b_q.zero && !a_q.zero && !a_q.nan && !a_q.infinite;
      if (a_q.nan || b_q.nan || flags[FLAG_NV]) begin
        prep_special = special_result(canonical_nan(fmt_q), flags);
      end else if (a_q.infinite || b_q.zero) begin
        prep_special = special_result(infinity(fmt_q, sign_q), flags);
      end else if (a_q.zero || b_q.infinite) begin
        prep_special = special_result(signed_zero(fmt_q, sign_q), flags);
      end else begin
        prep_is_special = 1'b0;
      end
    end
  end

  // four radix-2 srt steps a cycle on a carry-save residual, with on-the-fly
  // conversion of the quotient or root digits
  logic [ ResW-1:0] iter_sum;
  logic [ ResW-1:0] iter_carry;
  logic [RootW-1:0] iter_root;
  logic [RootW-1:0] iter_root_minus;
  logic [RootW-1:0] iter_mask;

  always_comb begin
    logic [ ResW-1:0] sum;
    logic [ ResW-1:0] carry;
    logic [RootW-1:0] root;
    logic [RootW-1:0] root_minus;
    logic [RootW-1:0] mask;
    sum = sum_q;
    carry = carry_q;
    root = root_q;
    root_minus = root_minus_q;
    mask = mask_q;
    for (int step = 0; step < StepsPerCycle; step++) begin
      logic [4:0] estimate;
      logic plus;
      logic minus;
      logic [ResW-1:0] multiple;
      logic [ResW-1:0] x;
      logic [ResW-1:0] y;
      logic [ResW-1:0] z;
      estimate = sum[ResW-2-:5] + carry[ResW-2-:5];
      plus = !estimate[4];
      minus = estimate[4] && (estimate != 5'b11111);
      if (!sqrt_q) multiple = divisor_q;
      else if (plus) multiple = ResW'({root, 1'b0}) | ResW'({1'b0, mask});
      else multiple = ResW'({root_minus, 1'b0}) | ResW'({1'b0, mask}) | ResW'({mask, 1'b0});
      x = sum << 1;
      y = carry << 1;
      z = plus ? ~multiple : (minus ? multiple : '0);
      sum = x ^ y ^ z;
      carry = {
        ((x[ResW-2:0] & y[ResW-2:0]) | (x[ResW-2:0] & z[ResW-2:0]) | (y[ResW-2:0] & z[ResW-2:0])),
        plus
      };
      if (plus) begin
        root_minus = root;
        root = root | mask;
      end else if (minus) begin
        root = root_minus | mask;
      end else begin
        root_minus = root_minus | mask;
      end
      mask = mask >> 1;
    end
    iter_sum = sum;
    iter_carry = carry;
    iter_root = root;
    iter_root_minus = root_minus;
    iter_mask = mask;
  end

  // fix: a negative residual takes the lower root, and the corrected
  // residual decides the sticky bit
  logic [RootW-1:0] fix_root;
  logic fix_sticky;

  always_comb begin
    logic [ResW-1:0] correction;
    logic [ResW-1:0] ulp;
    logic corrected_zero;
    ulp = (fmt_q == FMT_D) ? ResW'(1) : (ResW'(1) << 28);
    correction = sqrt_q ? (ResW'({root_minus_q, 1'b0}) | ulp) : divisor_q;
    // residual + correction is zero exactly when this holds, with no carry chain
    corrected_zero = (residual_q ^ correction) == ((residual_q | correction) << 1);
    if (residual_q[ResW-1]) begin
      fix_root   = root_minus_q;
      fix_sticky = !corrected_zero;
    end else begin
      fix_root   = root_q;
      fix_sticky = residual_q != '0;
    end
  end

  // norm: place the quotient and denormalize a tiny result
  fp_round_t norm_result;

  always_comb begin
    logic [63:0] mant;
    fp_exp_t exp;
    fp_exp_t below;
    logic [127:0] wide;
    if (root_q[Frac-1]) begin
      mant = {root_q[Frac-1:0], 8'd0};
      exp  = exp_q;
    end else begin
      mant = {root_q[Frac-2:0], 9'd0};
      exp  = exp_q - fp_exp_t'(1);
    end
    below = emin(fmt_q) - exp;
    wide = '0;
    norm_result = '0;
    norm_result.sign = sign_q;
    norm_result.fmt = fmt_q;
    norm_result.rm = rm_q;
    norm_result.sticky = sticky_q;
    if (below > 0) begin
      wide = {mant, 64'd0} >> ((below > fp_exp_t'(65)) ? 7'd65 : 7'(below));
      norm_result.mant = wide[127:64];
      norm_result.sticky = sticky_q || (wide[63:0] != '0);
      norm_result.exp = emin(fmt_q);
    end else begin
      norm_result.mant = mant;
      norm_result.exp  = exp;
    end
  end

  // control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= DIV_IDLE;
      granted_q <= 1'b0;
    end else if (state_q != DIV_IDLE && killed) begin
      state_q   <= DIV_IDLE;
      granted_q <= 1'b0;
    end else begin
      if (request && grant) granted_q <= 1'b1;
      case (state_q)
        DIV_IDLE: if (start) state_q <= DIV_PREP;
        DIV_PREP: state_q <= prep_is_special ? DIV_DONE : DIV_ITER;
        DIV_ITER: if (count_q == 4'd1) state_q <= DIV_REM;
        DIV_REM:  state_q <= DIV_FIX;
        DIV_FIX:  state_q <= DIV_NORM;
        DIV_NORM: state_q <= DIV_DONE;
        DIV_DONE: begin
          if (present) begin
            state_q   <= DIV_IDLE;
            granted_q <= 1'b0;
          end
        end
        default:  state_q <= DIV_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (request && grant) slot_count_q <= 2'(SlotDelay - 1);
    else if (slot_count_q != '0) slot_count_q <= slot_count_q - 2'd1;

    if (state_q == DIV_IDLE) begin
      tag_q  <= start_tag;
      sqrt_q <= start_sqrt;
      fmt_q  <= start_fmt;
      rm_q   <= start_rm;
      a_q    <= start_a;
      b_q    <= start_b;
      sign_q <= start_a.sign ^ (!start_sqrt && start_b.sign);
    end else begin
      tag_q <= tag_cleared(tag_q, kill);
    end

    case (state_q)
      DIV_PREP: begin
        exp_q <= prep_exp;
        result_q <= prep_special;
        count_q <= (fmt_q == FMT_D) ? 4'(CyclesD) : 4'(CyclesS);
        mask_q <= RootW'(1) << (Frac - 1);
        if (sqrt_q) begin
          // x/4 - 1 with x in [1, 4) by the parity of the exponent
          sum_q <= (ResW'(prep_a_mant) << (prep_odd ? 3 : 2)) - (ResW'(1) << Frac);
          divisor_q <= '0;
          root_q <= RootW'(1) << Frac;
        end else begin
          sum_q <= ResW'(prep_a_mant) << 2;
          divisor_q <= ResW'(prep_b_mant) << 3;
          root_q <= '0;
        end
        carry_q <= '0;
        root_minus_q <= '0;
      end
      DIV_ITER: begin
        sum_q <= iter_sum;
        carry_q <= iter_carry;
        root_q <= iter_root;
        root_minus_q <= iter_root_minus;
        mask_q <= iter_mask;
        count_q <= count_q - 4'd1;
      end
      DIV_REM:  residual_q <= sum_q + carry_q;
      DIV_FIX: begin
        root_q   <= fix_root;
        sticky_q <= fix_sticky;
      end
      DIV_NORM: result_q <= norm_result;
      default:  ;
    endcase
  end

endmodule
