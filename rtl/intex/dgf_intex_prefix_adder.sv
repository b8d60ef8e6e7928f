module dgf_intex_prefix_adder #(
    parameter int WIDTH = 64
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum,
    output logic             carry_out
);

  localparam int Levels = $clog2(WIDTH);

  // kogge-stone carry tree, with the carry in folded into bit 0's generate
  always_comb begin
    logic [WIDTH-1:0] half;
    logic [WIDTH-1:0] group_generate;
    logic [WIDTH-1:0] group_propagate;
    logic [WIDTH-1:0] next_generate;
    logic [WIDTH-1:0] next_propagate;
    half = a ^ b;
    group_generate = a & b;
    group_propagate = half;
    group_generate[0] = (a[0] & b[0]) | (half[0] & carry_in);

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

    sum = half ^ {group_generate[WIDTH-2:0], carry_in};
    carry_out = group_generate[WIDTH-1];
  end

endmodule
