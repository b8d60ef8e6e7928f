module dgf_dcache_amo
  import dgf_pkg::*;
(
    input  amo_op_e op,
    input  xlen_t   old_value,
    input  xlen_t   operand,
    input  logic    less_held,
    input  logic    carry_held,
    output logic    less,
    output logic    carry,
    output xlen_t   new_value
);

  // word operands arrive sign extended, which keeps the unsigned order of their low
  // halves, so one comparator serves every case. the comparison and the carry out of the
  // low half are held a cycle before use, so the result settles in the second cycle
  logic unsigned_less;
  assign unsigned_less = old_value < operand;
  always_comb begin
    if ((op == AMO_MIN) || (op == AMO_MAX)) begin
      less = (old_value[XLEN-1] != operand[XLEN-1]) ? old_value[XLEN-1] : unsigned_less;
    end else begin
      less = unsigned_less;
    end
  end

  logic [XLEN/2-1:0] low_sum;
  assign {carry, low_sum} = {1'b0, old_value[XLEN/2-1:0]} + {1'b0, operand[XLEN/2-1:0]};

  always_comb begin
    case (op)
      AMO_ADD:
      new_value = {
        old_value[XLEN-1:XLEN/2] + operand[XLEN-1:XLEN/2] + (XLEN / 2)'(carry_held), low_sum
      };
      AMO_XOR: new_value = old_value ^ operand;
      AMO_AND: new_value = old_value & operand;
      AMO_OR: new_value = old_value | operand;
      AMO_MIN, AMO_MINU: new_value = less_held ? old_value : operand;
      AMO_MAX, AMO_MAXU: new_value = less_held ? operand : old_value;
      default: new_value = operand;
    endcase
  end

endmodule
