module dgf_srt_digit (
    input  logic signed [7:0] estimate,
    input  logic        [3:0] index,
    output logic signed [2:0] digit
);

  typedef logic signed [7:0] threshold_t;

  // least estimate, in 1/32, that selects each digit, by the four divisor bits below its
  // leading one. The values are printed by dgf_srt_digit_table.py, which also checks a
  // table against the bounds of division and of the square root.
  localparam threshold_t MinusOne[16] = '{
      -25,
      -27,
      -28,
      -30,
      -31,
      -33,
      -34,
      -36,
      -36,
      -39,
      -40,
      -42,
      -43,
      -45,
      -46,
      -47
  };
  localparam threshold_t Zero[16] = '{
      -9,
      -9,
      -10,
      -10,
      -11,
      -11,
      -12,
      -12,
      -12,
      -13,
      -14,
      -14,
      -15,
      -15,
      -16,
      -16
  };
  localparam threshold_t PlusOne[16] = '{
      8,
      8,
      9,
      9,
      10,
      10,
      11,
      11,
      12,
      12,
      13,
      13,
      14,
      14,
      15,
      15
  };
  localparam threshold_t PlusTwo[16] = '{
      24,
      26,
      27,
      29,
      30,
      32,
      33,
      35,
      36,
      38,
      39,
      41,
      42,
      44,
      45,
      48
  };

  always_comb begin
    if (estimate >= PlusTwo[index]) digit = 3'sd2;
    else if (estimate >= PlusOne[index]) digit = 3'sd1;
    else if (estimate >= Zero[index]) digit = 3'sd0;
    else if (estimate >= MinusOne[index]) digit = -3'sd1;
    else digit = -3'sd2;
  end

endmodule
