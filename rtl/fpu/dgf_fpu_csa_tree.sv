module dgf_fpu_csa_tree #(
    parameter int WIDTH  = 64,
    parameter int INPUTS = 3
) (
    input  logic [INPUTS-1:0][WIDTH-1:0] terms,
    output logic [ WIDTH-1:0]            sum,
    output logic [ WIDTH-1:0]            carry
);

  // each level adds the vectors in threes until two are left. The two outputs add up to
  // the sum of the terms modulo 2 to the width.
  always_comb begin
    logic [INPUTS-1:0][WIDTH-1:0] row;
    logic [INPUTS-1:0][WIDTH-1:0] next;
    int count;
    int next_count;
    row   = terms;
    count = INPUTS;
    for (int level = 0; level < INPUTS; level++) begin
      if (count > 2) begin
        next = '0;
        next_count = 0;
        for (int i = 0; i + 2 < INPUTS; i += 3) begin
          if (i + 2 < count) begin
            next[next_count] = row[i] ^ row[i+1] ^ row[i+2];
            next[next_count+1] = ((row[i] & row[i+1]) | (row[i] & row[i+2]) |
                                  (row[i+1] & row[i+2])) << 1;
            next_count = next_count + 2;
          end
        end
        for (int i = 0; i < INPUTS; i++) begin
          if (i >= (count / 3) * 3 && i < count) begin
            next[next_count] = row[i];
            next_count = next_count + 1;
          end
        end
        row   = next;
        count = next_count;
      end
    end
    sum   = row[0];
    carry = (count > 1) ? row[1] : '0;
  end

endmodule
