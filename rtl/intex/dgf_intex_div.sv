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

  localparam int Digit = 4;
  localparam int Digits = XLEN / Digit;
  localparam int CountW = 5;
  localparam int RemW = XLEN + Digit;
  localparam int Multiples = (1 << Digit) - 1;
  localparam int Odds = 1 << (Digit - 1);
  // a grant comes six cycles before the write
  localparam int WriteDelay = 5;
  localparam int RequestAhead = 4;

  typedef enum logic [2:0] {
    DIV_IDLE,
    DIV_PREP,
    DIV_SETUP,
    DIV_ITER,
    DIV_FINISH,
    DIV_DONE
  } state_e;

  typedef logic [RemW-1:0] rem_t;

  state_e state_q;
  uop_t uop_q;
  md_op_e op_q;
  xlen_t a_q;
  xlen_t b_q;
  xlen_t dividend_q;
  xlen_t dividend_in_q;
  logic negate_quotient_q;
  logic negate_remainder_q;
  logic by_zero_q;
  logic word_q;
  logic remainder_q;
  rem_t [Odds-1:0] odd_q;
  xlen_t partial_q;
  xlen_t quotient_q;
  logic [CountW-1:0] count_q;
  xlen_t result_q;
  logic granted_q;
  logic [2:0] timer_q;

  md_op_e op_in;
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

  brmask_t kill_mask;
  logic    dies;
  assign kill_mask = kill_valid ? brmask_t'(1) << kill_tag : '0;
  assign dies = flush || |(uop_q.brmask & kill_mask);

  // setup: digits of the dividend and the divisor multiples
  logic  [CountW-1:0] digits;
  xlen_t              aligned;
  rem_t  [  Odds-1:0] odd;

  always_comb begin
    rem_t d;
    digits = CountW'(1);
    for (int i = 0; i < Digits; i++) begin
      if (|a_q[i*Digit+:Digit]) digits = CountW'(i + 1);
    end
    aligned = a_q << ((Digits - 32'(digits)) * Digit);
    d = rem_t'(b_q);
    odd[0] = d;
    odd[1] = (d << 1) + d;
    odd[2] = (d << 2) + d;
    odd[3] = (d << 3) - d;
    odd[4] = (d << 3) + d;
    odd[5] = (d << 3) + (d << 1) + d;
    odd[6] = (d << 3) + (d << 2) + d;
    odd[7] = (d << 4) - d;
  end

  // one radix-16 digit a cycle, every candidate compared at once
  rem_t shifted;
  assign shifted = {partial_q, dividend_q[XLEN-1-:Digit]};
  logic [Multiples:1] fits;
  logic [  Digit-1:0] digit;
  // its top digit is always zero once the digit is chosen
  /* verilator lint_off UNUSEDSIGNAL */
  rem_t               next_partial;
  /* verilator lint_on UNUSEDSIGNAL */

  rem_t [Multiples:1] difference;

  // even multiples are shifted odd ones
  for (genvar m = 1; m <= Multiples; m++) begin : g_candidate
    localparam int Shift = (m % 8 == 0) ? 3 : (m % 4 == 0) ? 2 : (m % 2 == 0) ? 1 : 0;
    localparam int Odd = m >> Shift;
    rem_t multiple;
    logic borrow_free;
    assign multiple = odd_q[Odd>>1] << Shift;
    dgf_intex_adder #(
        .WIDTH (RemW),
        .CHUNKS(4)
    ) u_subtract (
        .a        (shifted),
        .b        (~multiple),
        .carry_in (1'b1),
        .sum      (difference[m]),
        .carry_out(borrow_free)
    );
    assign fits[m] = borrow_free;
  end

  // fits is a thermometer code, so the digit is its population and the
  // new remainder an and-or of one-hot picks rather than a priority chain
  always_comb begin
    logic [Multiples:1] pick;
    digit = '0;
    next_partial = (!fits[1]) ? shifted : '0;
    for (int m = 1; m <= Multiples; m++) begin
      pick[m] = fits[m] && (m == Multiples || !fits[(m%Multiples)+1]);
      digit |= pick[m] ? Digit'(m) : '0;
      next_partial |= pick[m] ? difference[m] : '0;
    end
  end

  // finish: signs and the cases the specification fixes
  xlen_t finished;
  always_comb begin
    xlen_t quotient;
    xlen_t remainder;
    quotient  = negate_quotient_q ? -quotient_q : quotient_q;
    remainder = negate_remainder_q ? -partial_q : partial_q;
    if (by_zero_q) begin
      quotient  = '1;
      remainder = dividend_in_q;
    end
    finished = remainder_q ? remainder : quotient;
    if (word_q) finished = {{32{finished[31]}}, finished[31:0]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q   <= DIV_IDLE;
      granted_q <= 1'b0;
    end else if (state_q == DIV_IDLE) begin
      if (start && !(flush || |(uop.brmask & kill_mask))) state_q <= DIV_PREP;
      granted_q <= 1'b0;
    end else if (dies) begin
      state_q   <= DIV_IDLE;
      granted_q <= 1'b0;
    end else begin
      case (state_q)
        DIV_PREP: state_q <= DIV_SETUP;
        DIV_SETUP: state_q <= DIV_ITER;
        DIV_ITER: if (count_q == CountW'(1)) state_q <= DIV_FINISH;
        DIV_FINISH: state_q <= DIV_DONE;
        default: ;
      endcase
      if (request && grant) granted_q <= 1'b1;
      if (write_valid) begin
        state_q   <= DIV_IDLE;
        granted_q <= 1'b0;
      end
    end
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
        odd_q <= odd;
        dividend_q <= aligned;
        count_q <= digits;
        partial_q <= '0;
        quotient_q <= '0;
      end
      DIV_ITER: begin
        // the new remainder is below the divisor, so it fits 64 bits
        partial_q <= next_partial[XLEN-1:0];
        quotient_q <= {quotient_q[XLEN-Digit-1:0], digit};
        dividend_q <= dividend_q << Digit;
        count_q <= count_q - CountW'(1);
      end
      DIV_FINISH: result_q <= finished;
      default: ;
    endcase
    if (state_q == DIV_IDLE) uop_q.brmask <= clear_tag(uop.brmask, clear_valid, clear_tag_in);
    else uop_q.brmask <= clear_tag(uop_q.brmask, clear_valid, clear_tag_in);
    if (request && grant) timer_q <= 3'(WriteDelay);
    else if (granted_q && timer_q != '0) timer_q <= timer_q - 3'd1;
  end

  assign busy = state_q != DIV_IDLE;
  assign request = !granted_q && ((state_q == DIV_ITER && count_q <= CountW'(RequestAhead)) ||
      state_q == DIV_FINISH || state_q == DIV_DONE);
  assign request_pdst = uop_q.pdst;
  assign write_valid = granted_q && timer_q == '0 && state_q == DIV_DONE && !dies;
  assign write_uop = uop_q;
  assign write_data = result_q;

endmodule
