module dgf_fpu_round
  import dgf_pkg::*;
  import dgf_fpu_pkg::*;
(
    input  fp_round_t       in,
    output xlen_t           result,
    output logic      [4:0] flags
);

  logic double;
  logic [52:0] kept;
  logic guard;
  logic rest;
  logic [52:0] kept_unbounded;
  logic guard_unbounded;
  logic rest_unbounded;
  logic increment;
  logic [53:0] sum;
  logic carry;
  logic normal;
  fp_exp_t emax;
  fp_exp_t bias;
  logic overflow;
  logic inexact;
  logic tiny;
  logic to_infinity;
  logic [10:0] biased;
  logic [51:0] frac;

  assign double = in.fmt == FMT_D;
  assign emax   = double ? fp_exp_t'(1023) : fp_exp_t'(127);
  assign bias   = emax;

  // precision of the format
  always_comb begin
    if (double) begin
      kept            = in.mant[63:11];
      guard           = in.mant[10];
      rest            = |in.mant[9:0] || in.sticky;
      kept_unbounded  = in.mant[62:10];
      guard_unbounded = in.mant[9];
      rest_unbounded  = |in.mant[8:0] || in.sticky;
    end else begin
      kept            = {29'd0, in.mant[63:40]};
      guard           = in.mant[39];
      rest            = |in.mant[38:0] || in.sticky;
      kept_unbounded  = {29'd0, in.mant[62:39]};
      guard_unbounded = in.mant[38];
      rest_unbounded  = |in.mant[37:0] || in.sticky;
    end
  end

  assign increment = round_up(in.rm, in.sign, kept[0], guard, rest);
  assign sum = 54'(increment64({11'd0, kept}, increment));
  assign carry = double ? sum[53] : sum[24];
  assign normal = double ? sum[52] : sum[23];
  // The exponent tests and sums are made for both values of the rounding carry, which then
  // only selects, so they run beside the increment rather than after it.
  assign overflow = carry ? (in.exp >= emax) : (normal && in.exp > emax);
  assign inexact = guard || rest;

  // tininess after rounding: a value just below the smallest normal that
  // would round up to it with an unbounded exponent is not tiny
  always_comb begin
    logic ones;
    logic up;
    ones = double ? &kept_unbounded : &kept_unbounded[23:0];
    up   = round_up(in.rm, in.sign, kept_unbounded[0], guard_unbounded, rest_unbounded);
    tiny = !in.mant[63] && !(ones && up);
  end

  assign to_infinity = (in.rm == RM_RNE) || (in.rm == RM_RMM) || (in.rm == RM_RUP && !in.sign) ||
      (in.rm == RM_RDN && in.sign);

  // pack
  always_comb begin
    logic [10:0] biased_plain;
    logic [10:0] biased_carry;
    biased_plain = 11'(in.exp + bias);
    biased_carry = 11'(in.exp + bias + fp_exp_t'(1));
    biased = carry ? biased_carry : (normal ? biased_plain : 11'd0);
    frac = carry ? 52'd0 : (double ? sum[51:0] : {sum[22:0], 29'd0});
    if (in.special) begin
      result = in.special_value;
      flags  = in.flags;
    end else if (overflow) begin
      if (to_infinity) result = infinity(in.fmt, in.sign);
      else if (double) result = {in.sign, 63'h7fef_ffff_ffff_ffff};
      else result = {32'hffff_ffff, in.sign, 31'h7f7f_ffff};
      flags = in.flags;
      flags[FLAG_OF] = 1'b1;
      flags[FLAG_NX] = 1'b1;
    end else begin
      if (double) result = {in.sign, biased, frac};
      else result = {32'hffff_ffff, in.sign, biased[7:0], frac[51:29]};
      flags = in.flags;
      flags[FLAG_UF] = tiny && inexact;
      flags[FLAG_NX] = inexact;
    end
  end

endmodule
