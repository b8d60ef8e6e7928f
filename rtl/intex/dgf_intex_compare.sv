module dgf_intex_compare
  import dgf_pkg::*;
(
    input  xlen_t a,
    input  xlen_t b,
    output logic  less_signed,
    output logic  less_unsigned
);

  localparam int Levels = $clog2(XLEN);

  // a is below b when a + ~b + 1 has no carry out. The sign bit joins the carry tree last,
  // so the signed and unsigned forms share the tree below it.
  logic carry_below;

  always_comb begin
    xlen_t group_generate;
    xlen_t group_propagate;
    xlen_t inverse;
    inverse = ~b;
    group_generate = a & inverse;
    group_propagate = a | inverse;
    group_generate[XLEN-1] = 1'b0;
    group_propagate[XLEN-1] = 1'b1;

    // the carry in of one is bit 0's generate
    group_generate[0] = a[0] | inverse[0];

    for (int level = 0; level < Levels; level++) begin
      for (int i = 0; i < XLEN >> (level + 1); i++) begin
        group_generate[i]  = group_generate[2*i+1] | (group_propagate[2*i+1] & group_generate[2*i]);
        group_propagate[i] = group_propagate[2*i+1] & group_propagate[2*i];
      end
    end
    carry_below = group_generate[0];
  end

  assign less_unsigned = !((a[XLEN-1] && !b[XLEN-1]) || ((a[XLEN-1] == b[XLEN-1]) && carry_below));
  assign less_signed   = !((!a[XLEN-1] && b[XLEN-1]) || ((a[XLEN-1] == b[XLEN-1]) && carry_below));

endmodule
