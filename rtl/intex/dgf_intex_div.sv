module dgf_intex_div
  import dgf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic  start,
    input uop_t  uop,
    input xlen_t a,
    input xlen_t b,

    input logic   kill_valid,
    input brtag_t kill_tag,
    input logic   clear_valid,
    input brtag_t clear_tag_in,
    input logic   flush,

    output logic  busy,
    output logic  request,
    output preg_t request_pdst,
    input  logic  grant,

    output logic  write_valid,
    output uop_t  write_uop,
    output xlen_t write_data
);

  // residual: two's complement, two bits above 4 x the divisor and five below the dividend
  localparam int FracW = 5;
  localparam int RemW = XLEN + 3 + FracW;
  localparam int CountW = 5;
  localparam int LeadW = 7;
  localparam int EstimateW = 8;
  localparam int EstimateTop = RemW - 3;
  localparam int IndexW = 4;
  localparam int Candidates = 5;
  // a grant comes six cycles before the write
  localparam int WriteDelay = 5;
  localparam int RequestAhead = 4;

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_PREP,
    DIV_SETUP,
    DIV_ITER,
    DIV_REM,
    DIV_FIX,
    DIV_DONE
  } state_e;

  typedef logic [RemW-1:0] rem_t;
  typedef logic signed [2:0] digit_t;
  typedef logic signed [EstimateW-1:0] estimate_t;

  state_e              state_q;
  uop_t                uop_q;
  md_op_e              op_q;
  xlen_t               a_q;
  xlen_t               b_q;
  xlen_t               dividend_in_q;
  logic                negate_quotient_q;
  // a remainder that takes a negative dividend's sign
  logic                lower_q;
  // a copy of remainder_q for rem's result select
  logic                take_remainder_q;
  logic                by_zero_q;
  logic                short_q;
  logic                word_q;
  logic                remainder_q;
  xlen_t               divisor_q;
  logic   [ LeadW-1:0] lead_q;
  rem_t                sum_q;
  rem_t                carry_q;
  xlen_t               quotient_q;
  xlen_t               quotient_minus_q;
  digit_t [1:0]        digits_q;
  logic                result_sign_q;
  logic   [CountW-1:0] count_q;
  xlen_t               result_q;
  logic                granted_q;
  logic   [       2:0] timer_q;

  md_op_e              op_in;
  assign op_in = md_op_e'(uop.f.op[3:0]);

  function automatic logic is_word(md_op_e op);
    return op == MD_DIVW || op == MD_DIVUW || op == MD_REMW || op == MD_REMUW;
  endfunction

  function automatic logic is_signed(md_op_e op);
    return op == MD_DIV || op == MD_REM || op == MD_DIVW || op == MD_REMW;
  endfunction

  function automatic logic is_remainder(md_op_e op);
    return op == MD_REM || op == MD_REMU || op == MD_REMW || op == MD_REMUW;
  endfunction

  function automatic xlen_t extend(xlen_t value, logic word, logic signed_op);
    if (!word) return value;
    return signed_op ? {{32{value[31]}}, value[31:0]} : {32'd0, value[31:0]};
  endfunction

  function automatic logic [LeadW-1:0] leading_zeros(xlen_t value);
    logic [LeadW-1:0] count;
    count = LeadW'(XLEN);
    for (int i = 0; i < XLEN; i++) begin
      if (value[i]) count = LeadW'(XLEN - 1 - i);
    end
    return count;
  endfunction

  // leading bits of 4 x the residual, in units of 1/32 of the normalized divisor
  function automatic estimate_t residual_estimate(estimate_t sum, estimate_t carry);
    return sum + carry;
  endfunction

  // the subtrahend of one radix-4 step, inverted for a positive digit
  function automatic rem_t digit_term(digit_t digit, rem_t divisor);
    rem_t multiple;
    case (digit)
      3'sd2, -3'sd2: multiple = divisor << 1;
      3'sd1, -3'sd1: multiple = divisor;
      default: multiple = '0;
    endcase
    return (digit > 0) ? ~multiple : multiple;
  endfunction

  typedef struct packed {
    rem_t sum_word;
    rem_t carry_word;
  } csa_t;

  function automatic csa_t csa(rem_t x, rem_t y, rem_t z, logic carry_in);
    logic [RemW-2:0] majority;
    majority = (x[RemW-2:0] & y[RemW-2:0]) | (x[RemW-2:0] & z[RemW-2:0]) |
        (y[RemW-2:0] & z[RemW-2:0]);
    return '{sum_word: x ^ y ^ z, carry_word: {majority, carry_in}};
  endfunction

  typedef logic [Candidates-1:0] pick_t;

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

  // bit i of a step's subtrahend for a one-hot digit: twice or once the divisor, inverted
  // for a positive digit. Digit 0 subtracts nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pick_term(pick_t pick, rem_t divisor, int i);
    logic twice;
    twice = (i > 0) ? divisor[i-1] : 1'b0;
    return ((pick[0] | pick[4]) & twice | (pick[1] | pick[3]) & divisor[i]) ^ (pick[3] | pick[4]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic digit_t pick_digit(pick_t pick);
    digit_t digit;
    digit = '0;
    for (int c = 0; c < Candidates; c++) digit |= {3{pick[c]}} & digit_t'(c - 2);
    return digit;
  endfunction

  typedef struct packed {
    xlen_t quotient;
    xlen_t minus;
    xlen_t minus_two;
  } quotient_t;

  // two digits, the older first, into the quotient and the quotient less one and less two.
  // The low two bits of a digit and of the digit less one are the same modulo 4 on either
  // branch.
  function automatic quotient_t convert(xlen_t quotient_in, xlen_t minus_in,
                                        digit_t [1:0] digits);
    quotient_t result;
    xlen_t quotient;
    xlen_t quotient_minus;
    quotient = quotient_in;
    quotient_minus = minus_in;
    result.minus_two = '0;
    for (int step = 1; step >= 0; step--) begin
      xlen_t plain;
      xlen_t borrowed;
      logic [1:0] less;
      plain = quotient << 2;
      borrowed = quotient_minus << 2;
      less = digits[step][1:0] - 2'd1;
      if (step == 0) begin
        result.minus_two = ((digits[step] == 3'sd2) ? plain : borrowed) |
            xlen_t'({~digits[step][1], digits[step][0]});
      end
      quotient = ((digits[step] >= 0) ? plain : borrowed) | xlen_t'(digits[step][1:0]);
      quotient_minus = ((digits[step] > 0) ? plain : borrowed) | xlen_t'(less);
    end
    result.quotient = quotient;
    result.minus = quotient_minus;
    return result;
  endfunction

  brmask_t kill_mask;
  logic    dies;
  assign kill_mask = kill_valid ? brmask_t'(1) << kill_tag : '0;
  assign dies = flush || |(uop_q.brmask & kill_mask);

  // setup: normalize both magnitudes and count the quotient digits
  logic        [ LeadW-1:0] lead_a;
  logic        [ LeadW-1:0] lead_b;
  logic signed [   LeadW:0] span;
  logic signed [   LeadW:0] span_rounded;
  logic                     setup_short;
  logic        [CountW-1:0] setup_count;
  xlen_t                    normalized_a;
  rem_t                     setup_sum;

  always_comb begin
    lead_a = leading_zeros(a_q);
    lead_b = leading_zeros(b_q);
    span = $signed({1'b0, lead_b}) - $signed({1'b0, lead_a});
    span_rounded = span + (LeadW + 1)'(5);
    setup_short = span < 0 || by_zero_q;
    setup_count = setup_short ? CountW'(1) : CountW'(span_rounded >>> 2);
    normalized_a = a_q << lead_a;
    setup_sum = rem_t'(normalized_a) << span_rounded[1:0];
  end

  // two overlapped radix-4 steps a cycle: the second digit is chosen for every possible
  // first digit while the first one is selected
  rem_t divisor_scaled;
  logic [IndexW-1:0] index;
  digit_t first_digit;
  digit_t [Candidates-1:0] second_candidate;
  rem_t [Candidates-1:0] guess_term;
  csa_t first;
  csa_t second;

  assign divisor_scaled = rem_t'(divisor_q) << FracW;
  assign index = divisor_q[XLEN-2-:IndexW];

  dgf_srt_digit u_first (
      .estimate(residual_estimate(sum_q[EstimateTop-:EstimateW], carry_q[EstimateTop-:EstimateW])),
      .index   (index),
      .digit   (first_digit)
  );

  for (genvar c = 0; c < Candidates; c++) begin : g_candidate
    localparam digit_t Guess = digit_t'(c - 2);
    // a guess needs only the leading bits of its residual
    /* verilator lint_off UNUSEDSIGNAL */
    csa_t guess;
    /* verilator lint_on UNUSEDSIGNAL */
    estimate_t guess_estimate;
    assign guess_term[c] = digit_term(Guess, divisor_scaled);
    assign guess = csa(sum_q << 2, carry_q << 2, guess_term[c], Guess > 0);
    assign guess_estimate = residual_estimate(
        guess.sum_word[EstimateTop-:EstimateW], guess.carry_word[EstimateTop-:EstimateW]
    );
    dgf_srt_digit u_second (
        .estimate(guess_estimate),
        .index(index),
        .digit(second_candidate[c])
    );
  end

  // the digits travel one-hot, so that each term bit is an and-or of the divisor's bits
  pick_t [Candidates-1:0] candidate_pick;
  pick_t first_pick;
  pick_t second_pick;

  for (genvar c = 0; c < Candidates; c++) begin : g_candidate_pick
    assign candidate_pick[c] = digit_pick(second_candidate[c]);
  end

  assign first_pick  = digit_pick(first_digit);
  assign second_pick = candidate_for(first_pick, candidate_pick);

  always_comb begin
    rem_t first_term;
    rem_t second_term;
    for (int i = 0; i < RemW; i++) begin
      first_term[i]  = pick_term(first_pick, divisor_scaled, i);
      second_term[i] = pick_term(second_pick, divisor_scaled, i);
    end
    first = csa(sum_q << 2, carry_q << 2, first_term, first_pick[3] | first_pick[4]);
    second = csa(first.sum_word << 2, first.carry_word << 2, second_term,
                 second_pick[3] | second_pick[4]);
  end

  // Quotient digits are converted on the fly, a cycle after their choice: each cycle takes
  // the last cycle's two digits into the quotient and the quotient less one, and rem takes
  // the last two, with the quotient less two that a negative quotient needs.
  quotient_t converted;
  assign converted = convert(quotient_q, quotient_minus_q, digits_q);

  // rem: a negative residual takes the quotient less one and the divisor added back, and
  // both results take their signs here. A negative remainder is the complement of the
  // residual summed less one, and a negative quotient the complement of the quotient less
  // one, so no carry chain follows the adders and none is left for fix.
  csa_t  lowered;
  rem_t  low_sum;
  rem_t  low_carry;
  rem_t  residual;
  csa_t  restore;
  logic  residual_zero;
  rem_t  corrected;
  rem_t  remainder_word;
  xlen_t quotient_final;
  xlen_t rem_result;
  // the restored residual is below the divisor, so its top bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  rem_t  restored;
  logic  residual_carry;
  logic  restored_carry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  residual_negative;

  assign lowered = csa(sum_q, carry_q, '1, 1'b0);
  always_comb begin
    for (int i = 0; i < RemW; i++) begin
      low_sum[i] = lower_q ? lowered.sum_word[i] : sum_q[i];
      low_carry[i] = lower_q ? lowered.carry_word[i] : carry_q[i];
    end
  end
  assign restore = csa(low_sum, low_carry, divisor_scaled, 1'b0);

  dgf_intex_adder #(
      .WIDTH (RemW),
      .CHUNKS(6)
  ) u_residual (
      .a        (low_sum),
      .b        (low_carry),
      .carry_in (1'b0),
      .sum      (residual),
      .carry_out(residual_carry)
  );

  dgf_intex_adder #(
      .WIDTH (RemW),
      .CHUNKS(6)
  ) u_restored (
      .a        (restore.sum_word),
      .b        (restore.carry_word),
      .carry_in (1'b0),
      .sum      (restored),
      .carry_out(restored_carry)
  );

  // The lowered sum is negative also for a zero residual. Two words sum to all ones exactly
  // when one is the complement of the other, which finds that case without the carries.
  assign residual_zero = &(low_sum ^ low_carry);
  assign residual_negative = residual[RemW-1] && !(lower_q && residual_zero);

  always_comb begin
    for (int i = 0; i < RemW; i++) begin
      corrected[i] = residual_negative ? restored[i] : residual[i];
      remainder_word[i] = corrected[i] ^ lower_q;
    end
    for (int i = 0; i < XLEN; i++) begin
      if (negate_quotient_q) begin
        quotient_final[i] = residual_negative ? ~converted.minus_two[i] :
            ~converted.minus[i];
      end else begin
        quotient_final[i] = residual_negative ? converted.minus[i] :
            converted.quotient[i];
      end
      rem_result[i] = take_remainder_q ? remainder_word[FracW+i] :
          quotient_final[i];
    end
  end

  // fix: undo the normalization, and the cases the ISA fixes
  xlen_t finished;

  always_comb begin
    finished = remainder_q ? xlen_t'($signed({result_sign_q, result_q}) >>> lead_q) : result_q;
    if (by_zero_q) finished = remainder_q ? dividend_in_q : '1;
    else if (short_q) finished = remainder_q ? dividend_in_q : '0;
    if (word_q) finished = {{32{finished[31]}}, finished[31:0]};
  end

  // next state, so that the write flag can be a register of its own
  state_e state_d;
  logic granted_d;
  logic [2:0] timer_d;
  logic write_q;

  always_comb begin
    state_d   = state_q;
    granted_d = granted_q;
    if (state_q == DIV_IDLE) begin
      if (start && !(flush || |(uop.brmask & kill_mask))) state_d = DIV_PREP;
      granted_d = 1'b0;
    end else if (dies) begin
      state_d   = DIV_IDLE;
      granted_d = 1'b0;
    end else begin
      case (state_q)
        DIV_PREP:  state_d = DIV_SETUP;
        DIV_SETUP: state_d = DIV_ITER;
        DIV_ITER:  if (count_q == CountW'(1)) state_d = DIV_REM;
        DIV_REM:   state_d = DIV_FIX;
        DIV_FIX:   state_d = DIV_DONE;
        default:   ;
      endcase
      if (request && grant) granted_d = 1'b1;
      if (write_valid) begin
        state_d   = DIV_IDLE;
        granted_d = 1'b0;
      end
    end
    timer_d = timer_q;
    if (request && grant) timer_d = 3'(WriteDelay);
    else if (granted_q && timer_q != '0) timer_d = timer_q - 3'd1;
  end

  logic write_d;
  xlen_t write_data_q;

  assign write_d = granted_d && timer_d == '0 && state_d == DIV_DONE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= DIV_IDLE;
      granted_q <= 1'b0;
      write_q   <= 1'b0;
    end else begin
      state_q   <= state_d;
      granted_q <= granted_d;
      write_q   <= write_d;
    end
  end

  // The result is zero outside its write cycle, so that the shared port ors its writers'
  // data with no select behind this flag.
  always_ff @(posedge clk) begin
    write_data_q <= write_d ? (state_q == DIV_FIX ? finished : result_q) : '0;
  end

  always_ff @(posedge clk) begin
    case (state_q)
      DIV_IDLE: begin
        uop_q <= uop;
        op_q <= op_in;
        word_q <= is_word(op_in);
        remainder_q <= is_remainder(op_in);
        take_remainder_q <= is_remainder(op_in);
        a_q <= extend(a, is_word(op_in), is_signed(op_in));
        b_q <= extend(b, is_word(op_in), is_signed(op_in));
      end
      DIV_PREP: begin
        negate_quotient_q <= is_signed(op_q) && (a_q[XLEN-1] ^ b_q[XLEN-1]);
        lower_q <= is_remainder(op_q) && is_signed(op_q) && a_q[XLEN-1];
        by_zero_q <= b_q == '0;
        dividend_in_q <= a_q;
        if (is_signed(op_q) && a_q[XLEN-1]) a_q <= -a_q;
        if (is_signed(op_q) && b_q[XLEN-1]) b_q <= -b_q;
      end
      DIV_SETUP: begin
        short_q <= setup_short;
        count_q <= setup_count;
        divisor_q <= b_q << lead_b;
        lead_q <= lead_b;
        sum_q <= setup_sum;
        carry_q <= '0;
        quotient_q <= '0;
        quotient_minus_q <= '1;
        digits_q <= '0;
      end
      DIV_ITER: begin
        sum_q <= second.sum_word;
        carry_q <= second.carry_word;
        quotient_q <= converted.quotient;
        quotient_minus_q <= converted.minus;
        digits_q <= {first_digit, pick_digit(second_pick)};
        count_q <= count_q - CountW'(1);
      end
      // the remainder is still shifted by the divisor's normalization
      DIV_REM: begin
        result_q <= rem_result;
        result_sign_q <= remainder_q && remainder_word[FracW+XLEN];
      end
      DIV_FIX: result_q <= finished;
      default: ;
    endcase
    if (state_q == DIV_IDLE) uop_q.brmask <= clear_tag(uop.brmask, clear_valid, clear_tag_in);
    else uop_q.brmask <= clear_tag(uop_q.brmask, clear_valid, clear_tag_in);
    timer_q <= timer_d;
  end

  assign busy = state_q != DIV_IDLE;
  assign request = !granted_q && ((state_q == DIV_ITER && count_q <= CountW'(RequestAhead)) ||
      state_q == DIV_REM || state_q == DIV_FIX || state_q == DIV_DONE);
  assign request_pdst = uop_q.pdst;
  // a kill in the write cycle is applied by the caller, keeping it off the result path
  assign write_valid = write_q;
  assign write_uop = uop_q;
  assign write_data = write_data_q;

endmodule
