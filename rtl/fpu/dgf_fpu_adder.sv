module dgf_fpu_adder #(
    parameter int WIDTH = 64
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    output logic [  WIDTH:0] sum,
    output logic [  WIDTH:0] sum_plus_one
);

  localparam int Levels = $clog2(WIDTH);

  // kogge-stone carry tree. Each bit ends with the generate and propagate of every bit
  // at and below it, so both carry-in values come from the same tree.
  always_comb begin
    logic [WIDTH-1:0] half;
    logic [WIDTH-1:0] group_generate;
    logic [WIDTH-1:0] group_propagate;
    logic [WIDTH-1:0] next_generate;
    logic [WIDTH-1:0] next_propagate;
    logic [WIDTH-1:0] carry_plain;
    logic [WIDTH-1:0] carry_one;
    half = a ^ b;
    group_generate = a & b;
    group_propagate = half;

    for (int level = 0; level < Levels; level++) begin
      next_generate  = group_generate;
      next_propagate = group_propagate;
      for (int i = 1 << level; i < WIDTH; i++) begin
        next_generate[i]  = group_generate[i] | (group_propagate[i] & group_generate[i-(1<<level)]);
        next_propagate[i] = group_propagate[i] & group_propagate[i-(1<<level)];
      end
      group_generate  = next_generate;
      group_propagate = next_propagate;
    end

    carry_plain = {group_generate[WIDTH-2:0], 1'b0};
    carry_one = {group_generate[WIDTH-2:0] | group_propagate[WIDTH-2:0], 1'b1};
    sum = {group_generate[WIDTH-1], half ^ carry_plain};
    sum_plus_one = {group_generate[WIDTH-1] | group_propagate[WIDTH-1], half ^ carry_one};
  end

endmodule
