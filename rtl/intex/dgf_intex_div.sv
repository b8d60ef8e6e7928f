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
  localparam int CountW = 6;
  localparam int LeadW = 7;
  localparam int EstimateW = 8;
  localparam int EstimateTop = RemW - 3;
  localparam int IndexW = 4;
  // a grant comes six cycles before the write
  localparam int WriteDelay = 5;
  localparam int RequestAhead = 3;

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_PREP,
    DIV_SETUP,
    DIV_ITER,
    DIV_REM,
    DIV_SHIFT,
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
  logic                negate_remainder_q;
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
  xlen_t               shifted_remainder_q;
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

  // leading bits of 4 x the residual, in units of 1/32 of the normalized divisor. The carries
  // come from a prefix tree, because a plain sum maps to a ripple chain.
  function automatic estimate_t residual_estimate(estimate_t sum, estimate_t carry);
    logic [EstimateW-1:0] group_generate;
    logic [EstimateW-1:0] group_propagate;
    group_generate  = sum & carry;
    group_propagate = sum ^ carry;
    for (int reach = 1; reach < EstimateW; reach = reach * 2) begin
      for (int i = EstimateW - 1; i >= reach; i--) begin
        group_generate[i]  = group_generate[i] | (group_propagate[i] & group_generate[i-reach]);
        group_propagate[i] = group_propagate[i] & group_propagate[i-reach];
      end
    end
    return estimate_t'((sum ^ carry) ^ {group_generate[EstimateW-2:0], 1'b0});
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
    setup_count = setup_short ? CountW'(1) : CountW'(span_rounded >>> 1);
    normalized_a = a_q << lead_a;
    setup_sum = rem_t'(normalized_a) << span_rounded[0];
  end

  // one radix-4 step a cycle
  rem_t divisor_scaled;
  logic [IndexW-1:0] index;
  digit_t digit;
  csa_t step;
  xlen_t next_quotient;
  xlen_t next_quotient_minus;

  assign divisor_scaled = rem_t'(divisor_q) << FracW;
  assign index = divisor_q[XLEN-2-:IndexW];

  dgf_srt_digit u_digit (
      .estimate(residual_estimate(sum_q[EstimateTop-:EstimateW], carry_q[EstimateTop-:EstimateW])),
      .index   (index),
      .digit   (digit)
  );

  assign step = csa(sum_q << 2, carry_q << 2, digit_term(digit, divisor_scaled), digit > 0);

  // quotient digits converted on the fly, keeping the quotient and the quotient less one.
  // The low two bits of a digit and of the digit less one are the same modulo 4 on either
  // branch.
  always_comb begin
    logic [1:0] less;
    less = digit[1:0] - 2'd1;
    next_quotient = ((digit >= 0) ? quotient_q : quotient_minus_q) << 2 | xlen_t'(digit[1:0]);
    next_quotient_minus = ((digit > 0) ? quotient_q : quotient_minus_q) << 2 | xlen_t'(less);
  end

  // rem: a negative residual takes the quotient less one and the divisor added back
  rem_t residual;
  csa_t restore;
  // the restored residual is below the divisor, so its top bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  rem_t restored;
  logic residual_carry;
  logic restored_carry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign restore = csa(sum_q, carry_q, divisor_scaled, 1'b0);

  dgf_intex_adder #(
      .WIDTH (RemW),
      .CHUNKS(6)
  ) u_residual (
      .a        (sum_q),
      .b        (carry_q),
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

  // fix: undo the normalization and the signs, and the cases the ISA fixes
  xlen_t magnitude;
  xlen_t negated;
  logic  negate;
  xlen_t finished;

  // negate by flipping every bit above the lowest one, from a prefix tree of ors
  function automatic xlen_t negative(xlen_t value);
    xlen_t below;
    below = value;
    for (int reach = 1; reach < XLEN; reach = reach * 2) begin
      for (int i = XLEN - 1; i >= reach; i--) below[i] = below[i] | below[i-reach];
    end
    return value ^ (below << 1);
  endfunction

  assign magnitude = shifted_remainder_q;
  assign negate = remainder_q ? negate_remainder_q : negate_quotient_q;
  assign negated = negative(magnitude);

  always_comb begin
    finished = negate ? negated : magnitude;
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
        DIV_REM:   state_d = DIV_SHIFT;
        DIV_SHIFT: state_d = DIV_FIX;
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
        a_q <= extend(a, is_word(op_in), is_signed(op_in));
        b_q <= extend(b, is_word(op_in), is_signed(op_in));
      end
      DIV_PREP: begin
        negate_quotient_q <= is_signed(op_q) && (a_q[XLEN-1] ^ b_q[XLEN-1]);
        negate_remainder_q <= is_signed(op_q) && a_q[XLEN-1];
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
        quotient_minus_q <= '0;
      end
      DIV_ITER: begin
        sum_q <= step.sum_word;
        carry_q <= step.carry_word;
        quotient_q <= next_quotient;
        quotient_minus_q <= next_quotient_minus;
        count_q <= count_q - CountW'(1);
      end
      DIV_REM: begin
        // the corrected residual is the remainder shifted by the divisor's normalization
        if (residual[RemW-1]) begin
          quotient_q <= quotient_minus_q;
          shifted_remainder_q <= restored[FracW+:XLEN];
        end else begin
          shifted_remainder_q <= residual[FracW+:XLEN];
        end
      end
      // the result is held where the remainder was, shifted back or replaced by the quotient
      DIV_SHIFT:
      shifted_remainder_q <= remainder_q ? (shifted_remainder_q >> lead_q) : quotient_q;
      DIV_FIX: result_q <= finished;
      default: ;
    endcase
    if (state_q == DIV_IDLE) uop_q.brmask <= clear_tag(uop.brmask, clear_valid, clear_tag_in);
    else uop_q.brmask <= clear_tag(uop_q.brmask, clear_valid, clear_tag_in);
    timer_q <= timer_d;
  end

  assign busy = state_q != DIV_IDLE;
  assign request = !granted_q && ((state_q == DIV_ITER && count_q <= CountW'(RequestAhead)) ||
      state_q == DIV_REM || state_q == DIV_SHIFT || state_q == DIV_FIX || state_q == DIV_DONE);
  assign request_pdst = uop_q.pdst;
  // a kill in the write cycle is applied by the caller, keeping it off the result path
  assign write_valid = write_q;
  assign write_uop = uop_q;
  assign write_data = write_data_q;

endmodule
