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

  // residual: two's complement in units of 2^-58, so the last square-root term is whole.
  // quotient and root: one integer and 56 fraction bits.
  localparam int ResW = 62;
  localparam int Frac = 56;
  localparam int RootW = Frac + 1;
  localparam int EstimateW = 8;
  localparam int EstimateTop = 58;
  localparam int IndexW = 4;
  localparam int Candidates = 5;
  localparam int CyclesD = 14;
  localparam int CyclesS = 7;
  localparam int SlotDelay = 4;
  localparam int HalfW = ResW / 2;
  localparam int TermCopies = 4;
  localparam int SecondCopies = 4;
  localparam int FirstCopies = SecondCopies + TermCopies;

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_PREP,
    DIV_INIT,
    DIV_ITER,
    DIV_REM,
    DIV_FIX,
    DIV_NORM,
    DIV_DONE
  } div_state_e;

  typedef logic [ResW-1:0] res_t;
  typedef logic [RootW-1:0] root_t;
  typedef logic signed [2:0] digit_t;
  typedef logic signed [EstimateW-1:0] estimate_t;
  // one-hot digit, bit c standing for the digit c - 2
  typedef logic [Candidates-1:0] pick_t;

  typedef struct packed {
    res_t sum_word;
    res_t carry_word;
  } csa_t;

  typedef struct packed {
    root_t root;
    root_t root_minus;
  } root_pair_t;

  div_state_e state_q;
  fpu_tag_t tag_q;
  logic granted_q;
  logic [1:0] slot_count_q;
  logic [3:0] count_q;

  logic sqrt_q;
  // copies of sqrt_q for the digit tables' indices and for the step terms
  (* keep *) logic index_sqrt_q;
  (* keep *) logic term_sqrt_q;
  fp_fmt_e fmt_q;
  logic [2:0] rm_q;
  fp_value_t a_q;
  // only the significand of the divisor is kept once the signs are folded
  /* verilator lint_off UNUSEDSIGNAL */
  fp_value_t b_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic sign_q;
  fp_exp_t exp_q;
  logic odd_q;

  res_t sum_q;
  res_t carry_q;
  res_t divisor_q;
  root_t root_q;
  root_t root_minus_q;
  root_t mask_q;
  logic first_q;
  pick_t first_root_pick_q;
  logic low_carry_q;
  logic zero_q;
  logic corrected_zero_q;
  logic sticky_q;
  // the root's leading bit again for norm, away from the iteration's loads on root_q
  (* keep *) logic norm_top_q;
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

  function automatic csa_t csa(res_t x, res_t y, res_t z, logic carry_in);
    logic [ResW-2:0] majority;
    majority = (x[ResW-2:0] & y[ResW-2:0]) | (x[ResW-2:0] & z[ResW-2:0]) |
        (y[ResW-2:0] & z[ResW-2:0]);
    return '{sum_word: x ^ y ^ z, carry_word: {majority, carry_in}};
  endfunction

  // the estimate feeds every digit choice, so its carries come from a prefix tree rather than
  // the ripple adder that a plain sum becomes
  function automatic estimate_t residual_estimate(estimate_t sum, estimate_t carry);
    logic [EstimateW-1:0] group_generate;
    logic [EstimateW-1:0] group_propagate;
    group_generate  = sum & carry;
    group_propagate = sum ^ carry;
    for (int span = 1; span < EstimateW; span = span * 2) begin
      for (int i = EstimateW - 1; i >= span; i--) begin
        group_generate[i]  = group_generate[i] | (group_propagate[i] & group_generate[i-span]);
        group_propagate[i] = group_propagate[i] & group_propagate[i-span];
      end
    end
    return estimate_t'((sum ^ carry) ^ {group_generate[EstimateW-2:0], 1'b0});
  endfunction

  // the divisor bits that pick a digit: a root of exactly one counts as the top interval
  function automatic logic [IndexW-1:0] root_index(root_t root);
    return root[Frac] ? '1 : root[Frac-2-:IndexW];
  endfunction

  function automatic root_t digit_at(logic [1:0] value, root_t mask);
    return ({RootW{value[1]}} & (mask << 1)) | ({RootW{value[0]}} & mask);
  endfunction

  // on-the-fly conversion of one digit into the root and the root less one unit
  function automatic root_pair_t convert(digit_t digit, root_pair_t pair, root_t mask);
    logic [1:0] less;
    root_t plain;
    root_t borrowed;
    less = digit[1:0] - 2'd1;
    plain = pair.root;
    borrowed = pair.root_minus;
    return
    '{
        root: ((digit >= 0) ? plain : borrowed) | digit_at(digit[1:0], mask),
        root_minus: ((digit > 0) ? plain : borrowed) | digit_at(less, mask)
    }
    ;
  endfunction

  // the subtrahend of one radix-4 step, inverted for a positive digit. A root digit s
  // takes s times the root plus s/2 units of the step.
  function automatic res_t step_term(digit_t digit, logic sqrt, res_t divisor, root_pair_t pair,
                                     root_t mask);
    res_t multiple;
    res_t root;
    res_t root_minus;
    res_t unit;
    root = res_t'(pair.root);
    root_minus = res_t'(pair.root_minus);
    unit = res_t'(mask);
    multiple = '0;
    if (!sqrt) begin
      if (digit == 3'sd2 || digit == -3'sd2) multiple = divisor << 1;
      else if (digit != 3'sd0) multiple = divisor;
    end else begin
      case (digit)
        3'sd1:   multiple = (root << 2) | (unit << 1);
        3'sd2:   multiple = (root << 3) | (unit << 3);
        -3'sd1:  multiple = (root_minus << 2) | (unit << 3) | (unit << 2) | (unit << 1);
        -3'sd2:  multiple = (root_minus << 3) | (unit << 4) | (unit << 3);
        default: multiple = '0;
      endcase
    end
    return (digit > 0) ? ~multiple : multiple;
  endfunction

  function automatic pick_t digit_pick(digit_t digit);
    pick_t pick;
    for (int c = 0; c < Candidates; c++) pick[c] = digit == digit_t'(c - 2);
    return pick;
  endfunction

  function automatic pick_t candidate_for(pick_t first, pick_t [Candidates-1:0] candidate);
    pick_t pick;
    pick = '0;
    for (int c = 0; c < Candidates; c++) pick |= {Candidates{first[c]}} & candidate[c];
    return pick;
  endfunction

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

  // two overlapped radix-4 steps a cycle on a carry-save residual: the second digit is
  // chosen for every possible first digit while the first one is selected
  root_pair_t pair;
  logic [IndexW-1:0] divisor_index;
  estimate_t first_estimate;
  digit_t [Candidates-1:0] second_candidate;
  logic [Candidates-1:0][IndexW-1:0] guess_index;
  res_t [Candidates-1:0] guess_term;
  root_pair_t [Candidates-1:0] guess_pair;
  csa_t first;
  csa_t second;
  root_pair_t chosen_pair;
  root_pair_t second_pair;

  assign pair = '{root: root_q, root_minus: root_minus_q};
  assign divisor_index = divisor_q[Frac-:IndexW];
  assign first_estimate = residual_estimate(
      sum_q[EstimateTop-:EstimateW], carry_q[EstimateTop-:EstimateW]
  );

  // the digits travel one-hot, in copies that each steer a share of the bits, because a
  // single net to every term and root bit costs more than the digit choice itself
  digit_t table_digit;
  (* keep *) pick_t table_pick;
  (* keep *) pick_t [Candidates-1:0] candidate_pick;
  (* dont_touch *) pick_t [FirstCopies-1:0] first_pick;
  (* dont_touch *) pick_t [SecondCopies-1:0] second_pick;

  dgf_srt_digit u_first (
      .estimate(first_estimate),
      .index   (index_sqrt_q ? root_index(root_q) : divisor_index),
      .digit   (table_digit)
  );
  assign table_pick = digit_pick(table_digit);

  for (genvar c = 0; c < Candidates; c++) begin : g_candidate
    localparam digit_t Guess = digit_t'(c - 2);
    // a guess needs only the leading bits of its residual
    /* verilator lint_off UNUSEDSIGNAL */
    csa_t guess;
    /* verilator lint_on UNUSEDSIGNAL */
    estimate_t guess_estimate;
    assign guess_term[c] = step_term(Guess, term_sqrt_q, divisor_q, pair, mask_q);
    assign guess = csa(sum_q << 2, carry_q << 2, guess_term[c], Guess > 0);
    assign guess_pair[c] = convert(Guess, pair, mask_q);
    assign guess_index[c] = index_sqrt_q ? root_index(guess_pair[c].root) : divisor_index;
    assign guess_estimate = residual_estimate(
        guess.sum_word[EstimateTop-:EstimateW], guess.carry_word[EstimateTop-:EstimateW]
    );
    dgf_srt_digit u_second (
        .estimate(guess_estimate),
        .index(guess_index[c]),
        .digit(second_candidate[c])
    );
    assign candidate_pick[c] = digit_pick(second_candidate[c]);
  end

  // the first root digit comes from the operand, because the table needs a root within a
  // quarter of the result
  for (genvar k = 0; k < FirstCopies; k++) begin : g_first_pick
    assign first_pick[k] = first_q ? first_root_pick_q : table_pick;
  end

  for (genvar k = 0; k < SecondCopies; k++) begin : g_second_pick
    assign second_pick[k] = candidate_for(first_pick[k], candidate_pick);
  end

  always_comb begin
    res_t first_term;
    res_t second_term;
    res_t [Candidates-1:0] second_multiple;
    root_pair_t [Candidates-1:0] second_guess_pair;
    pick_t pick;

    first_term = '0;
    chosen_pair = '0;
    for (int i = 0; i < ResW; i++) begin
      pick = first_pick[SecondCopies + i * TermCopies / ResW];
      for (int c = 0; c < Candidates; c++) first_term[i] |= pick[c] & guess_term[c][i];
    end
    for (int i = 0; i < RootW; i++) begin
      pick = first_pick[SecondCopies + i * TermCopies / RootW];
      for (int c = 0; c < Candidates; c++) begin
        chosen_pair.root[i] |= pick[c] & guess_pair[c].root[i];
        chosen_pair.root_minus[i] |= pick[c] & guess_pair[c].root_minus[i];
      end
    end
    first = csa(sum_q << 2, carry_q << 2, first_term,
                first_pick[SecondCopies][3] | first_pick[SecondCopies][4]);

    for (int c = 0; c < Candidates; c++) begin
      second_multiple[c] = step_term(digit_t'(c - 2), term_sqrt_q, divisor_q, chosen_pair,
                                     mask_q >> 2);
      second_guess_pair[c] = convert(digit_t'(c - 2), chosen_pair, mask_q >> 2);
    end
    second_term = '0;
    second_pair = '0;
    for (int i = 0; i < ResW; i++) begin
      pick = second_pick[i * SecondCopies / ResW];
      for (int c = 0; c < Candidates; c++) second_term[i] |= pick[c] & second_multiple[c][i];
    end
    for (int i = 0; i < RootW; i++) begin
      pick = second_pick[i * SecondCopies / RootW];
      for (int c = 0; c < Candidates; c++) begin
        second_pair.root[i] |= pick[c] & second_guess_pair[c].root[i];
        second_pair.root_minus[i] |= pick[c] & second_guess_pair[c].root_minus[i];
      end
    end
    second = csa(first.sum_word << 2, first.carry_word << 2, second_term,
                 second_pick[0][3] | second_pick[0][4]);
  end

  // init: a dividend below the divisor is halved rather than quartered, so every quotient
  // lies in [1/4, 1/2)
  logic smaller;
  logic [5:0] root_top;
  digit_t init_root_digit;

  always_comb begin
    smaller  = a_q.mant < b_q.mant;
    root_top = odd_q ? a_q.mant[MANT_W-1-:6] : {1'b0, a_q.mant[MANT_W-1-:5]};
    if (root_top < 6'd25) init_root_digit = -3'sd2;
    else if (root_top >= 6'd49) init_root_digit = 3'sd0;
    else init_root_digit = -3'sd1;
  end

  // rem and fix: the sign of the final residual picks the root or the root less one, and
  // the residual, corrected where negative, decides the sticky bit
  logic [HalfW:0] low_sum;
  logic [HalfW:0] high_sum;
  res_t correction;
  csa_t corrected;

  always_comb begin
    res_t unit;
    unit = (fmt_q == FMT_D) ? res_t'(2) : (res_t'(1) << 29);
    correction = sqrt_q ? ((res_t'(root_minus_q) << 2) | unit) : divisor_q;
    corrected = csa(sum_q, carry_q, correction, 1'b0);
    low_sum = {1'b0, sum_q[HalfW-1:0]} + {1'b0, carry_q[HalfW-1:0]};
    high_sum = {1'b0, sum_q[ResW-1:HalfW]} + {1'b0, carry_q[ResW-1:HalfW]} +
        (HalfW + 1)'(low_carry_q);
  end

  // norm: place the quotient and denormalize a tiny result
  fp_round_t norm_result;

  always_comb begin
    logic [63:0] mant;
    fp_exp_t exp;
    fp_exp_t below;
    logic [127:0] wide;
    if (norm_top_q) begin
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
        DIV_PREP: state_q <= prep_is_special ? DIV_DONE : DIV_INIT;
        DIV_INIT: state_q <= DIV_ITER;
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
      index_sqrt_q <= start_sqrt;
      term_sqrt_q <= start_sqrt;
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
        odd_q <= prep_odd;
        result_q <= prep_special;
        a_q.mant <= prep_a_mant;
        b_q.mant <= prep_b_mant;
      end
      DIV_INIT: begin
        count_q <= (fmt_q == FMT_D) ? 4'(CyclesD) : 4'(CyclesS);
        mask_q <= RootW'(1) << (Frac - 2);
        carry_q <= '0;
        root_minus_q <= '0;
        first_q <= sqrt_q;
        first_root_pick_q <= digit_pick(init_root_digit);
        if (sqrt_q) begin
          // half of x - 1, with x = a/4 in [1/4, 1) by the parity of the exponent
          sum_q <= (res_t'(a_q.mant) << (odd_q ? 4 : 3)) - (res_t'(1) << 57);
          divisor_q <= '0;
          root_q <= RootW'(1) << Frac;
        end else begin
          sum_q <= res_t'(a_q.mant) << (smaller ? 4 : 3);
          divisor_q <= res_t'(b_q.mant) << 5;
          root_q <= '0;
          exp_q <= exp_q + fp_exp_t'(!smaller);
        end
      end
      DIV_ITER: begin
        sum_q <= second.sum_word;
        carry_q <= second.carry_word;
        root_q <= second_pair.root;
        root_minus_q <= second_pair.root_minus;
        mask_q <= mask_q >> 4;
        first_q <= 1'b0;
        count_q <= count_q - 4'd1;
      end
      DIV_REM: begin
        low_carry_q <= low_sum[HalfW];
        // a sum of zero shows as equal xor and shifted or, with no carry chain
        zero_q <= (sum_q ^ carry_q) == ((sum_q | carry_q) << 1);
        corrected_zero_q <= (corrected.sum_word ^ corrected.carry_word) ==
            ((corrected.sum_word | corrected.carry_word) << 1);
      end
      DIV_FIX: begin
        norm_top_q <= high_sum[HalfW-1] ? root_minus_q[Frac-1] : root_q[Frac-1];
        if (high_sum[HalfW-1]) begin
          root_q   <= root_minus_q;
          sticky_q <= !corrected_zero_q;
        end else begin
          sticky_q <= !zero_q;
        end
      end
      DIV_NORM: result_q <= norm_result;
      default:  ;
    endcase
  end

endmodule
